module tb_d2d_ctl_bench
  import tb_d2d_ctl_pkg::*;
#(
    parameter int FLIT_W = 8,
    parameter int SEQ_W = 3,
    parameter int LANES = 56,
    parameter int LANE_GROUPS = 2,
    parameter int GROUP_SPARES = 2,
    parameter int PATTERN_CYCLES = 16,
    parameter int FULL = 0,
    parameter int TRAIN_TIMEOUT = 400,
    parameter int TRAIN_ATTEMPTS = 3,
    parameter int BACKOFF_CYCLES = 200,
    parameter int TRAIN_ARM = 8,
    parameter string NAME = "small"
);

  localparam int CLK_HALF = 5;
  localparam int GROUP_LANES = LANES / LANE_GROUPS;
  localparam int GROUP_LOGICAL = GROUP_LANES - GROUP_SPARES;
  localparam int FRAME_W = LANE_GROUPS * GROUP_LOGICAL;
  localparam int VOTE_DISSENT = LANE_GROUPS * GROUP_SPARES;
  localparam int NUM_ERR = 8;
  localparam int NUM_STATES = 5;

  // link states, steps and error kinds as the specification numbers them
  localparam int S_TRAIN = 1;
  localparam int S_ACTIVE = 2;
  localparam int S_FAILED = 3;
  localparam int S_DOWN = 4;
  localparam int STEP_PRBS = 2;
  localparam int STEP_MAP = 3;
  localparam int E_LINK_FAILED = 0;
  localparam int E_LANE_EXCESS = 1;
  localparam int E_FAR_RESET = 2;
  localparam int E_TRAIN_TIMEOUT = 3;
  localparam int E_MAP_CRC = 4;
  localparam int E_SPARE_FAIL = 5;
  localparam int E_FAR_DOWN = 6;
  localparam int E_REWIND_LIMIT = 7;

  // the far TACK is seen after the vote and the word check, so the first cycles go unchecked
  localparam int CHECK_FIRST = VOTE_STAGES + 1;

  // frames are judged once both ends have been active this long
  localparam int SETTLE = 24;
  // a word's last bit on the lanes reaches the state in six cycles (lane registers, vote, parser)
  localparam int SETTLE_WORD = 8;
  localparam int UP_LIMIT = (FULL != 0) ? 4000 : 2000;

  logic clk;
  longint now;
  int passed;
  int failed;
  bit done;

  initial begin
    clk = 1'b0;
    forever #CLK_HALF clk = ~clk;
  end

  always @(posedge clk) now <= now + 1;

  // end inputs
  logic rst_n[2];
  logic rg_retrain[2];
  logic rg_auto_repair[2];
  logic [LANES-1:0] rg_lane_exclude[2];
  logic [15:0] rg_train_timeout[2];
  logic [3:0] rg_train_attempts[2];
  logic [15:0] rg_backoff_cycles[2];
  logic [7:0] rg_train_arm[2];
  logic [LANES-1:0] rx_at_thr[2];
  logic tx_retrain_req[2];
  logic [FRAME_W-1:0] frame_in[2];

  // end outputs
  wire [2:0] lc_state[2];
  wire [2:0] lc_step[2];
  wire [3:0] lc_attempts[2];
  wire lc_been_active[2];
  wire lc_tx_frame[2];
  wire [LANES-1:0] lc_tx_pat[2];
  wire lc_rx_en[2];
  wire lc_active[2];
  wire lc_enter_active[2];
  wire lc_down[2];
  wire lc_map_load[2];
  wire [LANES-1:0] lc_rx_map[2];
  wire [LANES-1:0] lc_tx_map[2];
  wire [LANES-1:0] lc_repaired[2];
  wire lc_link_up[2];
  wire lc_link_down[2];
  wire [NUM_ERR-1:0] lc_err[2];
  wire [$clog2(LANE_GROUPS)-1:0] lc_err_group[2];
  wire lc_ev_retrain[2];
  wire lc_ev_train_fail[2];

  // lanes and monitors
  wire [LANES-1:0] tx_lane[2];
  wire [LANES-1:0] rx_lane[2];
  wire [LANES-1:0] ln_rx_raw[2];
  wire rx_good[2];
  wire rx_bad[2];
  wire [FRAME_W-1:0] rx_frame[2];
  wire word_valid[2];
  wire word_crc_ok[2];
  wire [3:0] word_type[2];
  wire [LANES-1:0] word_payload[2];
  longint word_start[2];

  // faults of direction d, from end d to end 1 - d
  logic [LANES-1:0] f_stuck0[2];
  logic [LANES-1:0] f_stuck1[2];
  logic [LANES-1:0] f_open[2];
  logic [LANES-1:0] f_and[2];
  logic [LANES-1:0] f_or[2];
  logic [LANES-1:0] f_flip[2];

  // a scripted far end may take the place of end 1's lanes
  logic script_on;
  logic [LANES-1:0] script_lanes;
  wire [LANES-1:0] bond_in[2];

  assign bond_in[0] = tx_lane[0];
  assign bond_in[1] = script_on ? script_lanes : tx_lane[1];

  for (genvar e = 0; e < 2; e++) begin : g_end
    bn_d2d_ctl #(
        .FLIT_W        (FLIT_W),
        .SEQ_W         (SEQ_W),
        .LANES         (LANES),
        .LANE_GROUPS   (LANE_GROUPS),
        .GROUP_SPARES  (GROUP_SPARES),
        .PATTERN_CYCLES(PATTERN_CYCLES)
    ) u_ctl (
        .clk              (clk),
        .rst_n            (rst_n[e]),
        .run              (rst_n[e]),
        .ln_rx_raw        (ln_rx_raw[e]),
        .rx_bad           (rx_bad[e]),
        .rx_good          (rx_good[e]),
        .rx_at_thr        (rx_at_thr[e]),
        .tx_retrain_req   (tx_retrain_req[e]),
        .rg_retrain       (rg_retrain[e]),
        .rg_auto_repair   (rg_auto_repair[e]),
        .rg_lane_exclude  (rg_lane_exclude[e]),
        .rg_train_timeout (rg_train_timeout[e]),
        .rg_train_attempts(rg_train_attempts[e]),
        .rg_backoff_cycles(rg_backoff_cycles[e]),
        .rg_train_arm     (rg_train_arm[e]),
        .lc_state         (lc_state[e]),
        .lc_step          (lc_step[e]),
        .lc_attempts      (lc_attempts[e]),
        .lc_been_active   (lc_been_active[e]),
        .lc_tx_frame      (lc_tx_frame[e]),
        .lc_tx_pat        (lc_tx_pat[e]),
        .lc_rx_en         (lc_rx_en[e]),
        .lc_active        (lc_active[e]),
        .lc_enter_active  (lc_enter_active[e]),
        .lc_down          (lc_down[e]),
        .lc_map_load      (lc_map_load[e]),
        .lc_rx_map        (lc_rx_map[e]),
        .lc_tx_map        (lc_tx_map[e]),
        .lc_repaired      (lc_repaired[e]),
        .lc_link_up       (lc_link_up[e]),
        .lc_link_down     (lc_link_down[e]),
        .lc_err           (lc_err[e]),
        .lc_err_group     (lc_err_group[e]),
        .lc_ev_retrain    (lc_ev_retrain[e]),
        .lc_ev_train_fail (lc_ev_train_fail[e])
    );

    tb_d2d_ctl_lanes #(
        .LANES       (LANES),
        .LANE_GROUPS (LANE_GROUPS),
        .GROUP_SPARES(GROUP_SPARES)
    ) u_lanes (
        .clk        (clk),
        .rst_n      (rst_n[e]),
        .lc_tx_frame(lc_tx_frame[e]),
        .lc_tx_pat  (lc_tx_pat[e]),
        .lc_map_load(lc_map_load[e]),
        .lc_rx_map  (lc_rx_map[e]),
        .lc_tx_map  (lc_tx_map[e]),
        .lc_rx_en   (lc_rx_en[e]),
        .frame_in   (frame_in[e]),
        .tx_lane    (tx_lane[e]),
        .rx_lane    (rx_lane[e]),
        .ln_rx_raw  (ln_rx_raw[e]),
        .rx_good    (rx_good[e]),
        .rx_bad     (rx_bad[e]),
        .rx_frame   (rx_frame[e])
    );

    tb_d2d_ctl_words #(
        .LANES(LANES)
    ) u_words (
        .clk         (clk),
        .rst_n       (rst_n[e]),
        .now         (now),
        .lanes       (tx_lane[e]),
        .word_valid  (word_valid[e]),
        .word_crc_ok (word_crc_ok[e]),
        .word_type   (word_type[e]),
        .word_payload(word_payload[e]),
        .word_start  (word_start[e])
    );

    tb_d2d_ctl_bond #(
        .LANES(LANES)
    ) u_bond (
        .clk      (clk),
        .tx_lane  (bond_in[e]),
        .stuck0   (f_stuck0[e]),
        .stuck1   (f_stuck1[e]),
        .open_lane(f_open[e]),
        .short_and(f_and[e]),
        .short_or (f_or[e]),
        .flip     (f_flip[e]),
        .rx_lane  (rx_lane[1-e])
    );
  end

  // PRBS15 from the specification
  bit prbs[MAX_SEQ];

  initial begin
    for (int k = 0; k < MAX_SEQ; k++) prbs[k] = (k < 15) ? 1'b1 : prbs[k-15] ^ prbs[k-14];
  end

  // frame sources: random frames with a good CRC, or frames whose data bits spell TREQ words
  int frame_mode[2];
  int spell_bit [2];

  always @(negedge clk) begin
    for (int e = 0; e < 2; e++) begin
      bit [MAX_BITS-1:0] frame;
      bit [31:0] word;
      frame = '0;
      if (frame_mode[e] == 1) begin
        word = short_word(TREQ, 4'b0001);
        for (int index = 16; index < FRAME_W; index++) frame[index] = word[31-spell_bit[e]];
        spell_bit[e] = (spell_bit[e] + 1) % SHORT_LEN;
      end else begin
        for (int index = 16; index < FRAME_W; index++) frame[index] = 1'($urandom);
      end
      frame[15:0] = frame_crc(frame, FRAME_W);
      frame_in[e] = FRAME_W'(frame);
    end
  end

  // event counts, never cleared; a case compares them with a mark taken at its start
  int err_cnt[2][NUM_ERR];
  int err_group[2][NUM_ERR];
  int retrain_cnt[2];
  int train_fail_cnt[2];
  int map_load_cnt[2];
  int enter_active_cnt[2];
  int state_cycles[2][NUM_STATES];
  int state_entries[2][NUM_STATES];
  int failed_run[2];
  int failed_last_run[2];
  int failed_nonzero[2];
  int failed_no_break[2];
  int both_active_run;
  int judged_good[2];
  int judged_bad[2];
  int vote_one[2];
  int down_words[2];
  int down_other[2];
  int down_gap_bad[2];
  longint down_last_start[2];
  longint down_since[2];
  int treq_fresh[2];
  int treq_stale[2];
  int tack_words[2];
  int map_words[2];
  logic [LANES-1:0] pattern_first[2];
  logic [2:0] state_q[2];
  longint train_entry[2];
  longint first_timeout[2];

  always @(posedge clk) begin
    both_active_run <= (lc_active[0] && lc_active[1]) ? both_active_run + 1 : 0;
    for (int e = 0; e < 2; e++) begin
      for (int kind = 0; kind < NUM_ERR; kind++) begin
        if (lc_err[e][kind]) begin
          err_cnt[e][kind]   <= err_cnt[e][kind] + 1;
          err_group[e][kind] <= int'(lc_err_group[e]);
        end
      end
      if (lc_err[e][E_TRAIN_TIMEOUT] && first_timeout[e] < 0) first_timeout[e] <= now;
      if (lc_ev_retrain[e]) retrain_cnt[e] <= retrain_cnt[e] + 1;
      if (lc_ev_train_fail[e]) train_fail_cnt[e] <= train_fail_cnt[e] + 1;
      if (lc_map_load[e]) map_load_cnt[e] <= map_load_cnt[e] + 1;
      if (lc_enter_active[e]) enter_active_cnt[e] <= enter_active_cnt[e] + 1;
      if (rst_n[e]) begin
        state_cycles[e][lc_state[e]] <= state_cycles[e][lc_state[e]] + 1;
        if (lc_state[e] != state_q[e]) begin
          state_entries[e][lc_state[e]] <= state_entries[e][lc_state[e]] + 1;
          if (lc_state[e] == S_TRAIN && state_q[e] == 0) train_entry[e] <= now;
        end
      end
      state_q[e] <= rst_n[e] ? lc_state[e] : 3'd0;

      // back-off length and idle lanes, one TX register behind the state, after the one cycle of
      // alternate lanes that cuts the word of the failed attempt
      if (lc_state[e] == S_FAILED) begin
        failed_run[e] <= failed_run[e] + 1;
        if (state_q[e] == S_FAILED && failed_run[e] == 1) begin
          if (tx_lane[e] != alternate_lanes()) failed_no_break[e] <= failed_no_break[e] + 1;
        end else if (state_q[e] == S_FAILED && tx_lane[e] != '0) begin
          failed_nonzero[e] <= failed_nonzero[e] + 1;
        end
      end else begin
        if (failed_run[e] != 0) failed_last_run[e] <= failed_run[e];
        failed_run[e] <= 0;
      end

      // frames once the link has settled, and ones that the vote could take as a 1
      if (both_active_run > SETTLE) begin
        if (rx_good[e]) judged_good[e] <= judged_good[e] + 1;
        if (rx_bad[e]) judged_bad[e] <= judged_bad[e] + 1;
      end
      if (lc_active[e] && $countones(ln_rx_raw[e]) >= LANES - VOTE_DISSENT) begin
        vote_one[e] <= vote_one[e] + 1;
      end

      // words on the lanes of each end
      if (word_valid[e] && word_crc_ok[e] && word_type[e] == TREQ) begin
        if (word_payload[e][0]) treq_fresh[e] <= treq_fresh[e] + 1;
        else treq_stale[e] <= treq_stale[e] + 1;
      end
      if (word_valid[e] && word_crc_ok[e]) begin
        if (word_type[e] == TACK) tack_words[e] <= tack_words[e] + 1;
        if (word_type[e] == MAP) map_words[e] <= map_words[e] + 1;

        // the monitor reports a word one cycle after its last bit, which is pattern cycle 0
        if (word_type[e] == TACK) pattern_first[e] <= tx_lane[e];
      end
      if (lc_down[e] && down_since[e] < 0) down_since[e] <= now;
      if (!lc_down[e]) down_since[e] <= -1;
      if (word_valid[e] && down_since[e] >= 0 && word_start[e] > down_since[e]) begin
        if (word_crc_ok[e] && word_type[e] == DOWN) begin
          down_words[e] <= down_words[e] + 1;
          if (down_last_start[e] >= 0 && word_start[e] - down_last_start[e] != SHORT_LEN) begin
            down_gap_bad[e] <= down_gap_bad[e] + 1;
          end
          down_last_start[e] <= word_start[e];
        end else begin
          down_other[e] <= down_other[e] + 1;
        end
      end
    end
  end

  // marks
  int err_mark[2][NUM_ERR];
  int retrain_mark[2];
  int train_fail_mark[2];
  int map_load_mark[2];
  int enter_active_mark[2];
  int state_cycles_mark[2][NUM_STATES];
  int state_entries_mark[2][NUM_STATES];
  int judged_good_mark[2];
  int judged_bad_mark[2];
  int vote_one_mark[2];
  int down_words_mark[2];
  int down_other_mark[2];
  int down_gap_mark[2];
  int treq_fresh_mark[2];
  int treq_stale_mark[2];

  task automatic mark();
    for (int e = 0; e < 2; e++) begin
      for (int kind = 0; kind < NUM_ERR; kind++) err_mark[e][kind] = err_cnt[e][kind];
      for (int state = 0; state < NUM_STATES; state++) begin
        state_cycles_mark[e][state]  = state_cycles[e][state];
        state_entries_mark[e][state] = state_entries[e][state];
      end
      retrain_mark[e] = retrain_cnt[e];
      train_fail_mark[e] = train_fail_cnt[e];
      map_load_mark[e] = map_load_cnt[e];
      enter_active_mark[e] = enter_active_cnt[e];
      judged_good_mark[e] = judged_good[e];
      judged_bad_mark[e] = judged_bad[e];
      vote_one_mark[e] = vote_one[e];
      down_words_mark[e] = down_words[e];
      down_other_mark[e] = down_other[e];
      down_gap_mark[e] = down_gap_bad[e];
      treq_fresh_mark[e] = treq_fresh[e];
      treq_stale_mark[e] = treq_stale[e];
    end
  endtask

  function automatic int errors_since(int e, int kind);
    return err_cnt[e][kind] - err_mark[e][kind];
  endfunction

  function automatic int entries_since(int e, int state);
    return state_entries[e][state] - state_entries_mark[e][state];
  endfunction

  function automatic int cycles_since(int e, int state);
    return state_cycles[e][state] - state_cycles_mark[e][state];
  endfunction

  // physical lane i at i mod 2
  function automatic logic [LANES-1:0] alternate_lanes();
    logic [LANES-1:0] lanes;
    for (int lane = 0; lane < LANES; lane++) lanes[lane] = lane % 2;
    return lanes;
  endfunction

  // checks
  task automatic check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $error("%s cycle %0d: %s", NAME, now, what);
    end
  endtask

  task automatic tick(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic clear_faults();
    for (int d = 0; d < 2; d++) begin
      f_stuck0[d] = '0;
      f_stuck1[d] = '0;
      f_open[d] = '0;
      f_and[d] = '0;
      f_or[d] = '0;
      f_flip[d] = '0;
    end
  endtask

  task automatic defaults();
    for (int e = 0; e < 2; e++) begin
      rg_retrain[e] = 1'b0;
      rg_auto_repair[e] = 1'b1;
      rg_lane_exclude[e] = '0;
      rg_train_timeout[e] = 16'(TRAIN_TIMEOUT);
      rg_train_attempts[e] = 4'(TRAIN_ATTEMPTS);
      rg_backoff_cycles[e] = 16'(BACKOFF_CYCLES);
      rg_train_arm[e] = 8'(TRAIN_ARM);
      rx_at_thr[e] = '0;
      tx_retrain_req[e] = 1'b0;
      frame_mode[e] = 0;
    end
    clear_faults();
  endtask

  task automatic reset_end(int e, int cycles);
    @(negedge clk);
    rst_n[e] = 1'b0;
    tick(cycles);
    rst_n[e] = 1'b1;
  endtask

  task automatic reset_both();
    @(negedge clk);
    rst_n[0] = 1'b0;
    rst_n[1] = 1'b0;
    tick(3);
    rst_n[0] = 1'b1;
    rst_n[1] = 1'b1;
  endtask

  // wait until both ends are active, with frames flowing
  task automatic wait_up(string what, output int cycles);
    cycles = 0;
    while (!(lc_active[0] && lc_active[1]) && cycles < UP_LIMIT) begin
      tick(1);
      cycles++;
    end
    check(lc_active[0] && lc_active[1], $sformatf(
          "%s: link not up within %0d cycles (states %0d %0d)",
          what,
          UP_LIMIT,
          lc_state[0],
          lc_state[1]
          ));

    // the event counts and the word monitors trail the state by up to two cycles
    tick(3);
  endtask

  task automatic wait_state(int e, int state, int limit, string what);
    int cycles;
    cycles = 0;
    while (int'(lc_state[e]) != state && cycles < limit) begin
      tick(1);
      cycles++;
    end
    check(int'(lc_state[e]) == state, $sformatf(
          "%s: end %0d not in state %0d within %0d cycles", what, e, state, limit));
    tick(3);
  endtask

  task automatic wait_step(int e, int step, int limit, string what);
    int cycles;
    cycles = 0;
    while (!(int'(lc_state[e]) == S_TRAIN && int'(lc_step[e]) == step) && cycles < limit) begin
      tick(1);
      cycles++;
    end
    check(int'(lc_state[e]) == S_TRAIN && int'(lc_step[e]) == step, $sformatf(
          "%s: end %0d not at step %0d within %0d cycles", what, e, step, limit));
  endtask

  task automatic pulse_retrain(int e);
    rg_retrain[e] = 1'b1;
    tick(1);
    rg_retrain[e] = 1'b0;
  endtask

  // lane faults and the PRBS failures they must cause
  function automatic bit faulty_value(int d, int lane, int cycle, bit noise);
    bit value;
    value = prbs[cycle+lane];
    if (lane + 1 < LANES && f_and[d][lane]) value = prbs[cycle+lane] & prbs[cycle+lane+1];
    if (lane > 0 && f_and[d][lane-1]) value = prbs[cycle+lane-1] & prbs[cycle+lane];
    if (lane + 1 < LANES && f_or[d][lane]) value = prbs[cycle+lane] | prbs[cycle+lane+1];
    if (lane > 0 && f_or[d][lane-1]) value = prbs[cycle+lane-1] | prbs[cycle+lane];
    if (f_open[d][lane]) value = noise;
    if (f_stuck0[d][lane]) value = 1'b0;
    if (f_stuck1[d][lane]) value = 1'b1;
    return value;
  endfunction

  // An open lane is taken as failed: over the default pattern it escapes with odds of 2^-125,
  // and the small size places none.
  function automatic logic [LANES-1:0] prbs_failures(int d);
    logic [LANES-1:0] fails;
    fails = f_open[d];
    for (int lane = 0; lane < LANES; lane++) begin
      for (int cycle = CHECK_FIRST; cycle < PATTERN_CYCLES; cycle++) begin
        if (faulty_value(d, lane, cycle, 1'b0) != prbs[cycle+lane]) fails[lane] = 1'b1;
      end
    end
    return fails;
  endfunction

  function automatic logic [LANES-1:0] fault_lanes(int d);
    return f_stuck0[d] | f_stuck1[d] | f_open[d] | f_and[d] | (f_and[d] << 1) | f_or[d] |
        (f_or[d] << 1);
  endfunction

  // map rule: PRBS failures first, then candidates in ascending lane order while the group has room
  typedef struct {
    logic [LANES-1:0] map;
    logic [LANES-1:0] added;
    bit spare_fail;
    int fail_group;
    bit excess;
    int excess_group;
  } map_result_t;

  function automatic map_result_t reference_map(logic [LANES-1:0] fails, logic [LANES-1:0] exclude,
                                                logic [LANES-1:0] threshold);
    map_result_t result;
    result.map = '0;
    result.added = '0;
    result.spare_fail = 0;
    result.fail_group = -1;
    result.excess = 0;
    result.excess_group = -1;
    for (int group = 0; group < LANE_GROUPS; group++) begin
      int used;
      used = $countones(fails[group*GROUP_LANES+:GROUP_LANES]);
      if (used > GROUP_SPARES) begin
        if (!result.spare_fail) result.fail_group = group;
        result.spare_fail = 1;
      end else begin
        for (int local_lane = 0; local_lane < GROUP_LANES; local_lane++) begin
          int lane;
          lane = group * GROUP_LANES + local_lane;
          if (fails[lane]) begin
            result.map[lane] = 1'b1;
          end else if (exclude[lane] || threshold[lane]) begin
            if (used < GROUP_SPARES) begin
              result.map[lane] = 1'b1;
              if (threshold[lane]) result.added[lane] = 1'b1;
              used++;
            end else begin
              if (!result.excess) result.excess_group = group;
              result.excess = 1;
            end
          end
        end
      end
    end
    return result;
  endfunction

  // a random lane of a group, clear of the lanes already faulty in that direction and their
  // neighbours, whose fault the pattern must show
  function automatic int free_lane(int d, int group, fault_e kind);
    logic [LANES-1:0] taken;
    taken = fault_lanes(d);
    for (int attempt = 0; attempt < 1000; attempt++) begin
      int lane;
      bit clear;
      lane = group * GROUP_LANES + int'($urandom_range(GROUP_LANES - 1));
      clear = !taken[lane] && (lane == 0 || !taken[lane-1]) &&
          (lane + 1 >= LANES || !taken[lane+1]);
      if (kind == F_SHORT_AND || kind == F_SHORT_OR) begin
        clear = clear && (lane + 1) / GROUP_LANES == group && (lane + 2 >= LANES || !taken[lane+2]);
      end
      if (clear && detectable(d, lane, kind)) return lane;
    end
    return -1;
  endfunction

  function automatic bit detectable(int d, int lane, fault_e kind);
    bit seen_low;
    bit seen_high;
    bit pair_low;
    bit pair_high;
    seen_low  = 0;
    seen_high = 0;
    pair_low  = 0;
    pair_high = 0;
    if (kind == F_OPEN) return FULL != 0;
    for (int cycle = CHECK_FIRST; cycle < PATTERN_CYCLES; cycle++) begin
      bit here;
      bit next;
      here = prbs[cycle+lane];
      next = (lane + 1 < LANES) ? prbs[cycle+lane+1] : 1'b0;
      if (!here) seen_low = 1;
      if (here) seen_high = 1;
      if (here != next && here) pair_high = 1;
      if (here != next && !here) pair_low = 1;
    end
    case (kind)
      F_STUCK0: return seen_high;
      F_STUCK1: return seen_low;
      default:  return pair_low && pair_high;
    endcase
  endfunction

  task automatic add_fault(int d, int lane, fault_e kind);
    case (kind)
      F_STUCK0: f_stuck0[d][lane] = 1'b1;
      F_STUCK1: f_stuck1[d][lane] = 1'b1;
      F_OPEN: f_open[d][lane] = 1'b1;
      F_SHORT_AND: f_and[d][lane] = 1'b1;
      F_SHORT_OR: f_or[d][lane] = 1'b1;
      default: ;
    endcase
  endtask

  // count failed lanes per group in both directions, from single lanes and shorted pairs
  task automatic place_faults(int per_group);
    for (int d = 0; d < 2; d++) begin
      for (int group = 0; group < LANE_GROUPS; group++) begin
        int left;
        left = per_group;
        while (left > 0) begin
          fault_e kind;
          int lane;
          int draw;
          draw = int'($urandom_range(FULL != 0 ? 4 : 3));
          if (left >= 2 && draw >= 3) kind = ($urandom_range(1) != 0) ? F_SHORT_AND : F_SHORT_OR;
          else if (draw == 2 && FULL != 0) kind = F_OPEN;
          else kind = ($urandom_range(1) != 0) ? F_STUCK0 : F_STUCK1;
          lane = free_lane(d, group, kind);
          if (lane >= 0) begin
            add_fault(d, lane, kind);
            left -= (kind == F_SHORT_AND || kind == F_SHORT_OR) ? 2 : 1;
          end
        end
      end
    end
  endtask

  // end e receives direction 1 - e; its receiver's map goes to the far sender
  task automatic check_maps(string what);
    for (int e = 0; e < 2; e++) begin
      map_result_t expected;
      expected = reference_map(prbs_failures(1 - e), rg_lane_exclude[e] | lc_repaired[e], '0);
      check(lc_rx_map[e] == expected.map, $sformatf(
            "%s: end %0d RX map %h, expected %h", what, e, lc_rx_map[e], expected.map));
      check(lc_tx_map[1-e] == expected.map, $sformatf(
            "%s: end %0d TX map %h, expected %h", what, 1 - e, lc_tx_map[1-e], expected.map));
      check((fault_lanes(1 - e) & ~lc_rx_map[e]) == '0, $sformatf(
            "%s: end %0d keeps a faulty lane in use", what, e));
    end
  endtask

  task automatic check_frames(string what);
    mark();
    tick(SETTLE + 100);
    for (int e = 0; e < 2; e++) begin
      check(judged_good[e] - judged_good_mark[e] >= 90, $sformatf(
            "%s: end %0d received %0d good frames", what, e, judged_good[e] - judged_good_mark[e]));
      check(judged_bad[e] == judged_bad_mark[e], $sformatf(
            "%s: end %0d received %0d bad frames", what, e, judged_bad[e] - judged_bad_mark[e]));
    end
  endtask

  task automatic check_quiet(string what, int e, int allowed);
    for (int kind = 0; kind < NUM_ERR; kind++) begin
      if (!allowed[kind]) begin
        check(errors_since(e, kind) == 0, $sformatf(
              "%s: end %0d logged error kind %0d", what, e, kind));
      end
    end
  endtask

  // cases
  task automatic case_bringup(int per_group);
    string what;
    int cycles;
    logic [LANES-1:0] pattern_window;
    what = $sformatf("bring-up with %0d failed lanes per group", per_group);
    for (int lane = 0; lane < LANES; lane++) pattern_window[lane] = prbs[lane];
    defaults();
    place_faults(per_group);
    reset_both();
    mark();
    wait_up(what, cycles);
    $display("%s: %s, both ends active %0d cycles after reset", NAME, what, cycles);
    check_maps(what);
    for (int e = 0; e < 2; e++) begin
      check_quiet(what, e, 0);
      check(train_fail_cnt[e] == train_fail_mark[e], $sformatf(
            "%s: end %0d failed an attempt", what, e));
      check(map_load_cnt[e] - map_load_mark[e] == 1, $sformatf(
            "%s: end %0d loaded maps %0d times", what, e, map_load_cnt[e] - map_load_mark[e]));
      check(enter_active_cnt[e] - enter_active_mark[e] == 1, $sformatf(
            "%s: end %0d entered active %0d times",
            what,
            e,
            enter_active_cnt[e] - enter_active_mark[e]
            ));
      check(lc_been_active[e] && lc_link_up[e] && !lc_link_down[e], $sformatf(
            "%s: end %0d status", what, e));
      check(treq_fresh[e] - treq_fresh_mark[e] >= 2 && treq_stale[e] == treq_stale_mark[e],
            $sformatf(
            "%s: end %0d sent %0d FRESH and %0d other TREQs",
            what,
            e,
            treq_fresh[e] - treq_fresh_mark[e],
            treq_stale[e] - treq_stale_mark[e]
            ));
      check(lc_repaired[e] == '0, $sformatf("%s: end %0d REPAIRED not empty", what, e));
      check(pattern_first[e] == pattern_window && pattern_first[e][31:0] == 32'h20007fff, $sformatf(
            "%s: end %0d pattern cycle 0 %h", what, e, pattern_first[e]));
    end
    check_frames(what);
  endtask

  task automatic case_spare_fail();
    string what;
    int cycles;
    int lane;
    what = "three PRBS failures in a group";
    defaults();
    for (int count = 0; count < 3; count++) begin
      lane = free_lane(0, LANE_GROUPS - 1, F_STUCK1);
      add_fault(0, lane, F_STUCK1);
    end
    reset_both();
    mark();
    wait_state(1, S_FAILED, 4 * TRAIN_ATTEMPTS * TRAIN_TIMEOUT, what);
    check(errors_since(1, E_SPARE_FAIL) == TRAIN_ATTEMPTS, $sformatf(
          "%s: %0d SPARE_FAIL before FAILED", what, errors_since(1, E_SPARE_FAIL)));
    check(err_group[1][E_SPARE_FAIL] == LANE_GROUPS - 1, $sformatf(
          "%s: SPARE_FAIL group %0d", what, err_group[1][E_SPARE_FAIL]));
    check(train_fail_cnt[1] - train_fail_mark[1] == TRAIN_ATTEMPTS, $sformatf(
          "%s: %0d failed attempts", what, train_fail_cnt[1] - train_fail_mark[1]));
    check(errors_since(1, E_LINK_FAILED) == 1 && int'(lc_attempts[1]) == TRAIN_ATTEMPTS, $sformatf(
          "%s: LINK_FAILED %0d with %0d attempts",
          what,
          errors_since(
              1, E_LINK_FAILED
          ),
          lc_attempts[1]
          ));
    check(cycles_since(0, S_ACTIVE) == 0 && cycles_since(1, S_ACTIVE) == 0, $sformatf(
          "%s: an end was active", what));

    // back-off, then a good link once the fault is gone
    wait_state(1, S_TRAIN, BACKOFF_CYCLES + 10, what);
    tick(2);
    check(failed_last_run[1] == BACKOFF_CYCLES, $sformatf(
          "%s: back-off of %0d cycles", what, failed_last_run[1]));
    check(failed_nonzero[1] == 0, $sformatf("%s: lanes not idle in FAILED", what));
    check(failed_no_break[1] == 0, $sformatf("%s: no alternate lanes on entering FAILED", what));
    check(int'(lc_attempts[1]) == 0, $sformatf(
          "%s: attempts %0d after back-off", what, lc_attempts[1]));
    clear_faults();
    wait_up(what, cycles);
    check_maps(what);
    check_frames(what);
  endtask

  task automatic case_map_crc();
    string what;
    int cycles;
    what = "bad map CRC";
    defaults();
    reset_both();
    mark();
    wait_step(1, STEP_MAP, UP_LIMIT, what);
    tick(30);
    f_flip[1] = '1;
    tick(1);
    f_flip[1] = '0;
    wait_up(what, cycles);
    check(errors_since(0, E_MAP_CRC) == 1, $sformatf(
          "%s: end 0 logged %0d MAP_CRC", what, errors_since(0, E_MAP_CRC)));
    check(train_fail_cnt[0] - train_fail_mark[0] == 1, $sformatf(
          "%s: end 0 failed %0d attempts", what, train_fail_cnt[0] - train_fail_mark[0]));
    check_quiet(what, 0, 1 << E_MAP_CRC);
    check_quiet(what, 1, 0);
    check_maps(what);
    check_frames(what);
  endtask

  task automatic case_timeout();
    string what;
    int cycles;
    what = "timeout";
    defaults();
    f_stuck0[0] = '1;
    for (int e = 0; e < 2; e++) first_timeout[e] = -1;
    reset_both();
    mark();
    wait_state(1, S_FAILED, 2 * TRAIN_ATTEMPTS * TRAIN_TIMEOUT, what);
    check(first_timeout[1] - train_entry[1] == TRAIN_TIMEOUT, $sformatf(
          "%s: first step timed out after %0d cycles", what, first_timeout[1] - train_entry[1]));
    check(errors_since(1, E_TRAIN_TIMEOUT) == TRAIN_ATTEMPTS, $sformatf(
          "%s: end 1 logged %0d timeouts", what, errors_since(1, E_TRAIN_TIMEOUT)));
    check(errors_since(0, E_TRAIN_TIMEOUT) >= 1, $sformatf(
          "%s: end 0 logged %0d timeouts", what, errors_since(0, E_TRAIN_TIMEOUT)));
    check_quiet(what, 1, (1 << E_TRAIN_TIMEOUT) | (1 << E_LINK_FAILED));
    clear_faults();
    wait_up(what, cycles);
    check_maps(what);
    check_frames(what);
  endtask

  task automatic case_exclude();
    string what;
    int cycles;
    int lane;
    int excluded;
    what = "LANE_EXCLUDE beyond the spares";
    defaults();
    rg_lane_exclude[0][3] = 1'b1;
    rg_lane_exclude[0][7] = 1'b1;
    rg_lane_exclude[0][20] = 1'b1;
    lane = free_lane(0, LANE_GROUPS - 1, F_STUCK0);
    add_fault(0, lane, F_STUCK0);
    excluded = 0;
    for (int local_lane = 0; local_lane < GROUP_LANES; local_lane++) begin
      int candidate;
      candidate = (LANE_GROUPS - 1) * GROUP_LANES + local_lane;
      if (candidate != lane && excluded < 2) begin
        rg_lane_exclude[1][candidate] = 1'b1;
        excluded++;
      end
    end
    reset_both();
    mark();
    wait_up(what, cycles);
    check_maps(what);
    check(errors_since(0, E_LANE_EXCESS) == 1 && err_group[0][E_LANE_EXCESS] == 0, $sformatf(
          "%s: end 0 LANE_EXCESS %0d group %0d",
          what,
          errors_since(
              0, E_LANE_EXCESS
          ),
          err_group[0][E_LANE_EXCESS]
          ));
    check(errors_since(1, E_LANE_EXCESS) == 1 && err_group[1][E_LANE_EXCESS] == LANE_GROUPS - 1,
          $sformatf(
          "%s: end 1 LANE_EXCESS %0d group %0d",
          what,
          errors_since(
              1, E_LANE_EXCESS
          ),
          err_group[1][E_LANE_EXCESS]
          ));
    check(lc_repaired[0] == '0 && lc_repaired[1] == '0, $sformatf("%s: REPAIRED not empty", what));
    for (int e = 0; e < 2; e++) begin
      check_quiet(what, e, 1 << E_LANE_EXCESS);
      check(train_fail_cnt[e] == train_fail_mark[e], $sformatf(
            "%s: end %0d failed an attempt", what, e));
    end
    check_frames(what);
  endtask

  task automatic retrain_and_measure(int e, string what, output int cycles);
    pulse_retrain(e);
    cycles = 1;
    while (lc_state[e] == S_ACTIVE && cycles < 20) begin
      tick(1);
      cycles++;
    end
    check(int'(lc_state[e]) == S_TRAIN, $sformatf("%s: end %0d did not leave ACTIVE", what, e));
    while (!(lc_active[0] && lc_active[1]) && cycles < UP_LIMIT) begin
      tick(1);
      cycles++;
    end
    check(lc_active[0] && lc_active[1], $sformatf(
          "%s: link not back within %0d cycles", what, UP_LIMIT));
  endtask

  task automatic case_retrain_active();
    string what;
    int cycles;
    logic [LANES-1:0] maps[2];
    what = "RETRAIN in ACTIVE";
    defaults();
    place_faults(1);
    reset_both();
    wait_up(what, cycles);
    tick(40);
    maps[0] = lc_rx_map[0];
    maps[1] = lc_rx_map[1];
    mark();
    retrain_and_measure(0, what, cycles);
    $display("%s: RETRAIN write to lc_active at both ends in %0d cycles", NAME, cycles);
    if (FULL != 0) begin
      check(cycles < 1000, $sformatf("%s: retrain took %0d cycles, the budget is 1000", what, cycles
            ));
    end
    for (int e = 0; e < 2; e++) begin
      check(retrain_cnt[e] - retrain_mark[e] == 1, $sformatf(
            "%s: end %0d retrained %0d times", what, e, retrain_cnt[e] - retrain_mark[e]));
      check(train_fail_cnt[e] == train_fail_mark[e], $sformatf(
            "%s: end %0d failed an attempt", what, e));
      check(lc_rx_map[e] == maps[e], $sformatf("%s: end %0d map changed", what, e));
      check_quiet(what, e, 0);
      check(treq_stale[e] - treq_stale_mark[e] >= 2 && treq_fresh[e] == treq_fresh_mark[e],
            $sformatf("%s: end %0d sent FRESH in a retrain", what, e));
    end
    check_frames(what);

    // again from the other end
    mark();
    retrain_and_measure(1, what, cycles);
    $display("%s: RETRAIN write at the other end to lc_active at both ends in %0d cycles", NAME,
             cycles);
    check(retrain_cnt[0] - retrain_mark[0] == 1 && retrain_cnt[1] - retrain_mark[1] == 1, $sformatf(
          "%s: retrain counts from the other end", what));
    check_frames(what);
  endtask

  task automatic case_retrain_training();
    string what;
    int cycles;
    what = "RETRAIN during training";
    defaults();
    reset_both();
    mark();
    wait_step(0, STEP_PRBS, UP_LIMIT, what);
    pulse_retrain(0);
    wait_step(0, STEP_MAP, UP_LIMIT, what);
    pulse_retrain(0);
    wait_up(what, cycles);
    for (int e = 0; e < 2; e++) begin
      check(retrain_cnt[e] == retrain_mark[e], $sformatf("%s: end %0d retrained", what, e));
      check(train_fail_cnt[e] == train_fail_mark[e], $sformatf(
            "%s: end %0d failed an attempt", what, e));
      check(enter_active_cnt[e] - enter_active_mark[e] == 1, $sformatf(
            "%s: end %0d entered active %0d times",
            what,
            e,
            enter_active_cnt[e] - enter_active_mark[e]
            ));
      check_quiet(what, e, 0);
    end

    // the guard belongs to the ACTIVE state, so a write there retrains
    reset_both();
    mark();
    cycles = 0;
    while (!lc_map_load[0] && cycles < UP_LIMIT) begin
      tick(1);
      cycles++;
    end
    tick(3);
    check(int'(lc_state[0]) == S_ACTIVE && !lc_active[0], $sformatf(
          "%s: end 0 not in the guard (state %0d)", what, lc_state[0]));
    pulse_retrain(0);
    wait_up(what, cycles);
    check(retrain_cnt[0] - retrain_mark[0] == 1, $sformatf(
          "%s: end 0 retrained %0d times from the guard", what, retrain_cnt[0] - retrain_mark[0]));
    check_quiet(what, 0, 0);
  endtask

  task automatic case_rewind_limit();
    string what;
    int cycles;
    what = "tx_retrain_req";
    defaults();
    reset_both();
    wait_up(what, cycles);
    tick(20);
    mark();
    tx_retrain_req[1] = 1'b1;
    tick(1);
    tx_retrain_req[1] = 1'b0;
    tick(2);
    check(int'(lc_state[1]) == S_TRAIN, $sformatf("%s: end 1 in state %0d", what, lc_state[1]));
    wait_up(what, cycles);
    check(errors_since(1, E_REWIND_LIMIT) == 1, $sformatf(
          "%s: REWIND_LIMIT %0d", what, errors_since(1, E_REWIND_LIMIT)));
    check_quiet(what, 1, 1 << E_REWIND_LIMIT);
    check_quiet(what, 0, 0);
    check(retrain_cnt[0] - retrain_mark[0] == 1 && retrain_cnt[1] - retrain_mark[1] == 1, $sformatf(
          "%s: retrain counts %0d %0d",
          what,
          retrain_cnt[0] - retrain_mark[0],
          retrain_cnt[1] - retrain_mark[1]
          ));
    check_frames(what);
  endtask

  task automatic case_auto_repair_free();
    string what;
    int cycles;
    int lane;
    map_result_t expected;
    logic [LANES-1:0] threshold;
    what = "auto-repair with a free spare";
    defaults();
    place_faults(1);
    reset_both();
    wait_up(what, cycles);
    tick(20);

    // a lane that is not in the map, in a group with a spare left
    lane = -1;
    for (int attempt = 0; attempt < 1000 && lane < 0; attempt++) begin
      int draw;
      draw = int'($urandom_range(LANES - 1));
      if (!lc_rx_map[0][draw]) lane = draw;
    end
    mark();
    rx_at_thr[0][lane] = 1'b1;
    tick(4);
    check(int'(lc_state[0]) == S_TRAIN, $sformatf(
          "%s: end 0 did not retrain for lane %0d", what, lane));

    // at the small size the counter clears at once, so the lane reaches the map by its latch
    threshold = rx_at_thr[0];
    if (FULL == 0) rx_at_thr[0] = '0;
    wait_up(what, cycles);
    expected = reference_map(prbs_failures(1), '0, threshold);
    check(lc_rx_map[0] == expected.map && lc_tx_map[1] == expected.map, $sformatf(
          "%s: maps %h and %h, expected %h", what, lc_rx_map[0], lc_tx_map[1], expected.map));
    check(lc_rx_map[0][lane] && lc_repaired[0] == expected.added && lc_repaired[0][lane], $sformatf(
          "%s: REPAIRED %h for lane %0d", what, lc_repaired[0], lane));
    check(retrain_cnt[0] - retrain_mark[0] == 1, $sformatf(
          "%s: end 0 retrained %0d times", what, retrain_cnt[0] - retrain_mark[0]));
    check_quiet(what, 0, 0);
    check_quiet(what, 1, 0);

    // the lane is now in the map, so the counter at the threshold starts nothing
    mark();
    rx_at_thr[0][lane] = 1'b1;
    tick(100);
    check(retrain_cnt[0] == retrain_mark[0], $sformatf("%s: repaired lane retrained again", what));
    rx_at_thr[0] = '0;
    check_frames(what);

    // auto-repair off
    if (FULL == 0) begin
      for (int draw = 0; draw < LANES; draw++) begin
        if (!lc_rx_map[0][draw] && rx_at_thr[0] == '0) rx_at_thr[0][draw] = 1'b1;
      end
      rg_auto_repair[0] = 1'b0;
      mark();
      tick(200);
      check(retrain_cnt[0] == retrain_mark[0] && retrain_cnt[1] == retrain_mark[1], $sformatf(
            "%s: retrain with auto-repair off", what));
      rx_at_thr[0] = '0;
      rg_auto_repair[0] = 1'b1;
    end
  endtask

  task automatic case_auto_repair_full();
    string what;
    int cycles;
    int lane;
    logic [LANES-1:0] map_before;
    what = "auto-repair without a free spare";
    defaults();
    for (int count = 0; count < GROUP_SPARES; count++) begin
      lane = free_lane(1, 0, F_STUCK0);
      add_fault(1, lane, F_STUCK0);
    end
    reset_both();
    wait_up(what, cycles);
    map_before = lc_rx_map[0];
    lane = -1;
    for (int draw = GROUP_LANES - 1; draw >= 0; draw--) begin
      if (!map_before[draw] && lane < 0) lane = draw;
    end
    mark();
    rx_at_thr[0][lane] = 1'b1;
    tick(300);
    check(retrain_cnt[0] == retrain_mark[0] && int'(lc_state[0]) == S_ACTIVE, $sformatf(
          "%s: end 0 retrained for lane %0d", what, lane));

    // a retrain drops the lane and reports it
    retrain_and_measure(0, what, cycles);
    check(lc_rx_map[0] == map_before, $sformatf(
          "%s: map %h, expected %h", what, lc_rx_map[0], map_before));
    check(errors_since(0, E_LANE_EXCESS) == 1 && err_group[0][E_LANE_EXCESS] == 0, $sformatf(
          "%s: LANE_EXCESS %0d group %0d",
          what,
          errors_since(
              0, E_LANE_EXCESS
          ),
          err_group[0][E_LANE_EXCESS]
          ));
    check(lc_repaired[0] == '0, $sformatf("%s: REPAIRED %h", what, lc_repaired[0]));
    check_quiet(what, 0, 1 << E_LANE_EXCESS);
    rx_at_thr[0] = '0;
    check_frames(what);
  endtask

  task automatic case_one_end_reset();
    string what;
    int cycles;
    what = "reset of one end alone";
    defaults();
    reset_both();
    wait_up(what, cycles);
    tick(50);
    mark();
    reset_end(1, 4);
    wait_state(0, S_DOWN, 20 * SHORT_LEN, what);
    check(errors_since(0, E_FAR_RESET) == 1 && retrain_cnt[0] - retrain_mark[0] == 1, $sformatf(
          "%s: end 0 FAR_RESET %0d, retrains %0d",
          what,
          errors_since(
              0, E_FAR_RESET
          ),
          retrain_cnt[0] - retrain_mark[0]
          ));
    check(lc_down[0] && lc_link_down[0] && !lc_link_up[0], $sformatf("%s: end 0 status", what));
    check(treq_stale[0] - treq_stale_mark[0] >= 2 && treq_fresh[0] == treq_fresh_mark[0], $sformatf(
          "%s: end 0 sent FRESH after being active", what));
    check(treq_fresh[1] - treq_fresh_mark[1] >= 2, $sformatf("%s: end 1 sent no FRESH TREQ", what));

    // the survivor stays DOWN and keeps the reset end out of ACTIVE
    mark();
    tick(2 * (BACKOFF_CYCLES + TRAIN_ATTEMPTS * TRAIN_TIMEOUT));
    check(int'(lc_state[0]) == S_DOWN && cycles_since(0, S_DOWN
          ) == 2 * (BACKOFF_CYCLES + TRAIN_ATTEMPTS * TRAIN_TIMEOUT), $sformatf(
          "%s: end 0 left DOWN", what));
    check(cycles_since(1, S_ACTIVE) == 0, $sformatf("%s: end 1 was active", what));
    check(errors_since(1, E_FAR_DOWN) >= TRAIN_ATTEMPTS && entries_since(1, S_FAILED) >= 1,
          $sformatf(
          "%s: end 1 FAR_DOWN %0d, FAILED %0d",
          what,
          errors_since(
              1, E_FAR_DOWN
          ),
          entries_since(
              1, S_FAILED
          )
          ));
    check(
        down_words[0] - down_words_mark[0] > 20 && down_other[0] == down_other_mark[0] &&
              down_gap_bad[0] == down_gap_mark[0],
        $sformatf(
        "%s: end 0 sent %0d DOWN words, %0d others, %0d gaps",
        what,
        down_words[0] - down_words_mark[0],
        down_other[0] - down_other_mark[0],
        down_gap_bad[0] - down_gap_mark[0]
        ));

    // the survivor's own reset gives a good link
    mark();
    reset_end(0, 4);
    wait_up(what, cycles);
    check(treq_fresh[0] - treq_fresh_mark[0] >= 2, $sformatf(
          "%s: end 0 not FRESH after its reset", what));
    check(!lc_down[0] && !lc_link_down[0], $sformatf("%s: end 0 still DOWN", what));
    check_quiet(what, 0, 0);
    check_maps(what);
    check_frames(what);
  endtask

  task automatic case_spelled_treq();
    string what;
    int cycles;
    what = "frames spelling TREQ while ACTIVE";
    defaults();
    reset_both();
    wait_up(what, cycles);
    tick(40);
    for (int phase = 0; phase < 2; phase++) begin
      mark();
      rg_train_arm[0] = (phase == 0) ? 8'(TRAIN_ARM) : 8'd0;
      spell_bit[1] = 0;
      frame_mode[1] = 1;
      tick(20 * SHORT_LEN);
      frame_mode[1] = 0;
      tick(SETTLE);
      check(
          retrain_cnt[0] == retrain_mark[0] && retrain_cnt[1] == retrain_mark[1] &&
                lc_active[0] && lc_active[1],
          $sformatf("%s: retrain with TRAIN_ARM %0d", what, rg_train_arm[0]));
      check(judged_bad[0] == judged_bad_mark[0] && judged_good[0] - judged_good_mark[0] > 600,
            $sformatf(
            "%s: %0d good and %0d bad frames",
            what,
            judged_good[0] - judged_good_mark[0],
            judged_bad[0] - judged_bad_mark[0]
            ));
      check(vote_one[0] == vote_one_mark[0], $sformatf(
            "%s: %0d cycles could vote a 1", what, vote_one[0] - vote_one_mark[0]));
    end
  endtask

  // scripted far end: training words, pattern and gaps driven on end 1's lanes, one cycle each
  task automatic script_bits(bit [MAX_BITS-1:0] bits, int count);
    for (int index = count - 1; index >= 0; index--) begin
      script_lanes = {LANES{bits[index]}};
      tick(1);
    end
  endtask

  task automatic script_word(bit [3:0] kind, logic [LANES-1:0] payload, bit bad_crc = 0);
    bit [MAX_BITS-1:0] body;
    bit [15:0] crc;
    int payload_len;
    payload_len = (kind == MAP) ? LANES : 4;
    body = '0;
    body[payload_len+:4] = kind;
    for (int index = 0; index < payload_len; index++) body[index] = payload[index];
    crc = word_crc(body, payload_len + 4) ^ {15'd0, bad_crc};
    script_bits(MAX_BITS'(SYNC), 8);
    script_bits(body, payload_len + 4);
    script_bits(MAX_BITS'(crc), 16);
    script_lanes = '0;
  endtask

  task automatic script_pattern();
    for (int cycle = 0; cycle < PATTERN_CYCLES; cycle++) begin
      for (int lane = 0; lane < LANES; lane++) script_lanes[lane] = prbs[cycle+lane];
      tick(1);
    end
    script_lanes = '0;
  endtask

  // end 0 trains against the script with end 1 held in reset
  task automatic script_start();
    defaults();
    script_on = 1'b1;
    script_lanes = '0;
    @(negedge clk);
    rst_n[0] = 1'b0;
    rst_n[1] = 1'b0;
    tick(3);
    rst_n[0] = 1'b1;
    mark();
  endtask

  task automatic script_end();
    script_on = 1'b0;
    script_lanes = '0;
    rst_n[1] = 1'b1;
  endtask

  // TREQs until end 0 has sent two and the script two
  task automatic script_req(int treqs_before);
    int sent;
    sent = 0;
    while (sent < 2 || treq_fresh[0] - treqs_before < 2) begin
      script_word(TREQ, 1);
      sent++;
    end
  endtask

  task automatic case_script_clip();
    string what;
    int treqs_before;
    int cycles;
    logic [LANES-1:0] forged;
    logic [LANES-1:0] clipped;
    what = "far map over the spares";
    script_start();
    treqs_before = treq_fresh[0];

    // a word of an unsent type first, which is ignored
    script_word(4'd7, '1);
    script_req(treqs_before);
    script_word(TACK, '0);
    script_pattern();

    // three lanes of group 0 and one of the last group: the two lowest of group 0 are kept
    forged = '0;
    forged[GROUP_LANES-1] = 1'b1;
    forged[5] = 1'b1;
    forged[9] = 1'b1;
    forged[LANES-2] = 1'b1;
    clipped = forged;
    clipped[GROUP_LANES-1] = 1'b0;
    script_word(MAP, forged);
    cycles = 0;
    while (!lc_link_up[0] && cycles < 40) begin
      script_word(READY, '0);
      cycles++;
    end
    check(lc_link_up[0], $sformatf("%s: end 0 not ACTIVE", what));
    check(lc_tx_map[0] == clipped, $sformatf(
          "%s: TX map %h, expected %h", what, lc_tx_map[0], clipped));
    check(lc_rx_map[0] == '0, $sformatf("%s: RX map %h", what, lc_rx_map[0]));
    check(map_words[0] > 0, $sformatf("%s: end 0 sent no MAP word", what));
    check(train_fail_cnt[0] == train_fail_mark[0], $sformatf("%s: end 0 failed an attempt", what));
    check_quiet(what, 0, 0);
    script_end();
  endtask

  task automatic case_script_rules();
    string what;
    int treqs_before;
    int tacks_before;
    int timeouts;
    what = "TREQ and MAP rules against a scripted far end";
    script_start();
    treqs_before = treq_fresh[0];
    tacks_before = tack_words[0];
    script_req(treqs_before);

    // TREQs after the end's own TACK but before the far TACK are the far end's last REQ words
    while (tack_words[0] == tacks_before) script_word(TREQ, 1);
    script_word(TREQ, 1);
    script_word(TREQ, 1);
    check(int'(lc_step[0]) == STEP_PRBS && train_fail_cnt[0] == train_fail_mark[0], $sformatf(
          "%s: TREQ before the far TACK moved end 0 to step %0d", what, lc_step[0]));

    // a MAP word with a bad CRC that ends in step PRBS fails the attempt
    script_word(MAP, '0, 1);
    tick(SETTLE_WORD);
    check(errors_since(0, E_MAP_CRC) == 1 && train_fail_cnt[0] - train_fail_mark[0] == 1, $sformatf(
          "%s: MAP_CRC %0d in step PRBS", what, errors_since(0, E_MAP_CRC)));
    check(int'(lc_step[0]) == 0 && lc_attempts[0] == 1, $sformatf(
          "%s: step %0d and attempts %0d after MAP_CRC", what, lc_step[0], lc_attempts[0]));

    // after the far TACK a TREQ restarts training without a failed attempt
    mark();
    treqs_before = treq_fresh[0];
    script_req(treqs_before);
    script_word(TACK, '0);
    script_pattern();
    wait_step(0, STEP_MAP, 100, what);
    script_word(TREQ, 1);
    tick(SETTLE_WORD);
    check(int'(lc_step[0]) == 0 && train_fail_cnt[0] == train_fail_mark[0], $sformatf(
          "%s: step %0d and %0d failed attempts after a TREQ in step MAP",
          what,
          lc_step[0],
          train_fail_cnt[0] - train_fail_mark[0]
          ));
    check_quiet(what, 0, 0);

    // with TRAIN_ATTEMPTS at 0 the end never enters FAILED, and the count stops at its top
    mark();
    rg_train_attempts[0] = 4'd0;
    rg_train_timeout[0] = 16'd40;
    script_lanes = '0;
    tick(17 * 40 + 20);
    check(entries_since(0, S_FAILED) == 0 && errors_since(0, E_LINK_FAILED) == 0, $sformatf(
          "%s: FAILED with TRAIN_ATTEMPTS 0", what));
    timeouts = errors_since(0, E_TRAIN_TIMEOUT);
    check(timeouts >= 16 && lc_attempts[0] == 4'hf, $sformatf(
          "%s: %0d timeouts, attempts %0d", what, timeouts, lc_attempts[0]));

    // a TRAIN_TIMEOUT of 1 ends every step after one cycle
    mark();
    rg_train_timeout[0] = 16'd1;
    tick(50);
    timeouts = errors_since(0, E_TRAIN_TIMEOUT);
    check(timeouts >= 45, $sformatf(
          "%s: %0d timeouts in 50 cycles with TRAIN_TIMEOUT 1", what, timeouts));
    script_end();
  endtask

  // a cycle in which no bit can be voted
  task automatic script_break();
    for (int lane = 0; lane < LANES; lane++) script_lanes[lane] = lane[0];
    tick(1);
    script_lanes = '0;
  endtask

  // a TREQ whose SYNC is cut by a cycle without a voted bit
  task automatic script_split_treq();
    bit [31:0] word;
    word = short_word(TREQ, 4'b0001);
    script_bits(MAX_BITS'(word[31:28]), 4);
    script_break();
    script_bits(MAX_BITS'(word[27:0]), 28);
    script_lanes = '0;
  endtask

  task automatic case_script_fresh();
    string what;
    int cycles;
    int tacks_before;
    what = "FRESH and SYNC rules against a scripted far end";

    // SYNC bits on both sides of a cycle without a voted bit make no word
    script_start();
    tacks_before = tack_words[0];
    for (int count = 0; count < 4; count++) script_split_treq();
    tick(TRAIN_TIMEOUT);
    check(tack_words[0] == tacks_before && errors_since(0, E_TRAIN_TIMEOUT) >= 1, $sformatf(
          "%s: end 0 took a TREQ with a cut SYNC", what));
    script_end();

    // an end that has been ACTIVE enters DOWN only when both TREQs carry FRESH
    defaults();
    reset_both();
    wait_up(what, cycles);
    tick(40);
    mark();
    script_on = 1'b1;
    script_lanes = '0;
    tick(TRAIN_ARM + 4);
    script_word(TREQ, 1);
    script_word(TREQ, 0);
    tick(2 * SHORT_LEN + SETTLE_WORD);
    check(retrain_cnt[0] - retrain_mark[0] == 1 && int'(lc_state[0]) == S_TRAIN && errors_since(
          0, E_FAR_RESET) == 0, $sformatf(
          "%s: end 0 in state %0d, FAR_RESET %0d after one FRESH TREQ",
          what,
          lc_state[0],
          errors_since(
              0, E_FAR_RESET
          )
          ));
    script_on = 1'b0;
    wait_up(what, cycles);
    check(lc_state[0] != S_DOWN && lc_state[1] != S_DOWN, $sformatf("%s: an end in DOWN", what));
  endtask

  // an ACTIVE end joins on a TREQ only after TRAIN_ARM bad frames in a row
  task automatic case_arm();
    string what;
    int cycles;
    what = "TRAIN_ARM";
    defaults();
    reset_both();
    wait_up(what, cycles);
    tick(40);

    // one TREQ word is 32 bad frames, fewer than the run needed
    mark();
    rg_train_arm[0] = 8'(SHORT_LEN + 8);
    script_on = 1'b1;
    script_word(TREQ, '0);
    tick(SETTLE_WORD);
    script_on = 1'b0;
    tick(SETTLE);
    check(retrain_cnt[0] == retrain_mark[0] && lc_active[0], $sformatf(
          "%s: end 0 joined with TRAIN_ARM %0d", what, rg_train_arm[0]));

    // a shorter run arms the end, and the same word makes it join
    mark();
    rg_train_arm[0] = 8'(SHORT_LEN - 8);
    script_on = 1'b1;
    script_word(TREQ, '0);
    tick(SETTLE_WORD);
    script_on = 1'b0;
    check(retrain_cnt[0] - retrain_mark[0] == 1 && int'(lc_state[0]) == S_TRAIN, $sformatf(
          "%s: end 0 did not join with TRAIN_ARM %0d", what, rg_train_arm[0]));
    wait_up(what, cycles);
    check(retrain_cnt[1] - retrain_mark[1] == 1, $sformatf("%s: end 1 did not follow", what));
    check_quiet(what, 0, 0);
    check_quiet(what, 1, 0);
    check_frames(what);
  endtask

  // cases of each size
  initial begin
    passed = 0;
    failed = 0;
    done = 0;
    now = 0;
    both_active_run = 0;
    for (int e = 0; e < 2; e++) begin
      rst_n[e] = 1'b0;
      spell_bit[e] = 0;
      state_q[e] = 3'd0;
      failed_run[e] = 0;
      failed_last_run[e] = 0;
      failed_nonzero[e] = 0;
      failed_no_break[e] = 0;
      judged_good[e] = 0;
      judged_bad[e] = 0;
      vote_one[e] = 0;
      down_words[e] = 0;
      down_other[e] = 0;
      down_gap_bad[e] = 0;
      down_last_start[e] = -1;
      down_since[e] = -1;
      treq_fresh[e] = 0;
      treq_stale[e] = 0;
      tack_words[e] = 0;
      map_words[e] = 0;
      pattern_first[e] = '0;
      retrain_cnt[e] = 0;
      train_fail_cnt[e] = 0;
      map_load_cnt[e] = 0;
      enter_active_cnt[e] = 0;
      train_entry[e] = 0;
      first_timeout[e] = -1;
      for (int kind = 0; kind < NUM_ERR; kind++) begin
        err_cnt[e][kind]   = 0;
        err_group[e][kind] = -1;
      end
      for (int state = 0; state < NUM_STATES; state++) begin
        state_cycles[e][state]  = 0;
        state_entries[e][state] = 0;
      end
    end
    script_on = 1'b0;
    script_lanes = '0;
    defaults();
    tick(2);

    // the reference words against the specification's table
    check(short_word(TREQ, 4'd0) == 32'he410f3c1 && short_word(TREQ, 4'd1
          ) == 32'he411e3e0 && short_word(TACK, 4'd0) == 32'he420c592 && short_word(READY, 4'd0
          ) == 32'he440a934 && short_word(DOWN, 4'd0) == 32'he450bb05, "reference training words");

    if (FULL != 0) begin
      case_bringup(0);
      case_bringup(1);
      case_bringup(2);
      case_auto_repair_free();
      case_retrain_active();
    end else begin
      case_bringup(0);
      case_bringup(1);
      case_bringup(2);
      case_spare_fail();
      case_map_crc();
      case_timeout();
      case_exclude();
      case_retrain_active();
      case_retrain_training();
      case_rewind_limit();
      case_auto_repair_free();
      case_auto_repair_full();
      case_one_end_reset();
      case_spelled_treq();
      case_script_clip();
      case_script_rules();
      case_arm();
      case_script_fresh();
    end
    done = 1;
  end

endmodule
