module tb_d2d_rx #(
    parameter int FLIT_W = 128,
    parameter int SEQ_W = 6,
    parameter int LANES = 184,
    parameter int LANE_GROUPS = 4,
    parameter int GROUP_SPARES = 2,
    parameter int RANDOM_CYCLES = 20000
);
  `include "bn_d2d_defs.vh"

  localparam int CLK_HALF = 5;
  localparam int SPACE = 1 << SEQ_W;
  localparam int HALF = SPACE / 2;
  localparam int COUNT_MAX = (1 << REPAIR_CNT_W) - 1;
  localparam int RESERVED_W = FRAME_W - FR_USED;
  localparam int THRESHOLD = 32;

  typedef logic [FRAME_W-1:0] frame_t;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #CLK_HALF clk = ~clk;
  end

  // unit inputs
  logic run;
  frame_t ln_rx_frame;
  logic [FRAME_W*SEL_W-1:0] ln_rx_sel;
  logic lc_rx_en;
  logic lc_down;
  logic [REPAIR_CNT_W-1:0] rg_repair_threshold;
  logic [WINDOW_W-1:0] rg_repair_window;

  // unit outputs
  wire fo_valid;
  wire [LINK_W-1:0] fo_link;
  wire [D2D_NUM_VC-1:0] rx_co_credit;
  wire rx_ack_valid;
  wire [SEQ_W-1:0] rx_ack_seq;
  wire rx_nak;
  wire [SEQ_W-1:0] rx_ack_e;
  wire rx_nak_req;
  wire rx_bad;
  wire rx_good;
  wire rx_err_state;
  wire [LANES*REPAIR_CNT_W-1:0] rx_repair_cnt;
  wire [LANES-1:0] rx_at_thr;
  wire rx_ev_good;
  wire rx_ev_bad;
  wire rx_ev_flit;
  wire rx_ev_nak;

  bn_d2d_rx #(
      .FLIT_W      (FLIT_W),
      .SEQ_W       (SEQ_W),
      .LANES       (LANES),
      .LANE_GROUPS (LANE_GROUPS),
      .GROUP_SPARES(GROUP_SPARES)
  ) u_rx (
      .clk                (clk),
      .rst_n              (rst_n),
      .run                (run),
      .ln_rx_frame        (ln_rx_frame),
      .ln_rx_sel          (ln_rx_sel),
      .lc_rx_en           (lc_rx_en),
      .lc_down            (lc_down),
      .rg_repair_threshold(rg_repair_threshold),
      .rg_repair_window   (rg_repair_window),
      .fo_valid           (fo_valid),
      .fo_link            (fo_link),
      .rx_co_credit       (rx_co_credit),
      .rx_ack_valid       (rx_ack_valid),
      .rx_ack_seq         (rx_ack_seq),
      .rx_nak             (rx_nak),
      .rx_ack_e           (rx_ack_e),
      .rx_nak_req         (rx_nak_req),
      .rx_bad             (rx_bad),
      .rx_good            (rx_good),
      .rx_err_state       (rx_err_state),
      .rx_repair_cnt      (rx_repair_cnt),
      .rx_at_thr          (rx_at_thr),
      .rx_ev_good         (rx_ev_good),
      .rx_ev_bad          (rx_ev_bad),
      .rx_ev_flit         (rx_ev_flit),
      .rx_ev_nak          (rx_ev_nak)
  );

  // frame CRC: polynomial 0x1021, seed 0xffff, bits FRAME_W-1 down to 16 highest first, inverted
  function automatic logic [15:0] frame_crc(frame_t frame);
    logic [15:0] crc;
    logic feedback;
    crc = 16'hffff;
    for (int position = FRAME_W - 1; position >= 16; position--) begin
      feedback = crc[15] ^ frame[position];
      crc = {crc[14:0], 1'b0};
      if (feedback) crc = crc ^ 16'h1021;
    end
    return crc ^ 16'hffff;
  endfunction

  function automatic logic [15:0] syndrome_of(frame_t frame);
    return frame[15:0] ^ frame_crc(frame);
  endfunction

  function automatic frame_t seal(frame_t frame);
    frame_t sealed;
    sealed = frame;
    sealed[15:0] = frame_crc(frame);
    return sealed;
  endfunction

  typedef struct {
    logic [SEQ_W-1:0] ack;
    logic nak;
    logic [SEQ_W-1:0] seq;
    logic cr_valid;
    logic [D2D_VC_W-1:0] cr_vc;
    logic fv;
    logic [LINK_W-1:0] link;
    logic [FRAME_W-1:0] reserved;
  } fields_t;

  function automatic frame_t build(fields_t fields);
    frame_t frame;
    frame = '0;
    frame[FR_ACK_HI:FR_ACK_LO] = fields.ack;
    frame[FR_NAK] = fields.nak;
    frame[FR_SEQ_HI:FR_SEQ_LO] = fields.seq;
    frame[FR_BODY_LO+BD_CR_VALID] = fields.cr_valid;
    frame[FR_BODY_LO+BD_CR_VC_LO+:D2D_VC_W] = fields.cr_vc;
    frame[FR_BODY_LO+BD_FV] = fields.fv;
    frame[FR_BODY_LO+BD_LINK_LO+:LINK_W] = fields.link;
    for (int position = FR_USED; position < FRAME_W; position++) begin
      frame[position] = fields.reserved[position];
    end
    return seal(frame);
  endfunction

  function automatic logic [LINK_W-1:0] random_link();
    logic [LINK_W-1:0] link;
    for (int position = 0; position < LINK_W; position++) link[position] = 1'($urandom);
    return link;
  endfunction

  function automatic int chance(int percent);
    return ($urandom_range(99) < percent) ? 1 : 0;
  endfunction

  // inputs driven in the next cycle
  logic next_run;
  logic next_rx_en;
  logic next_down;
  logic [REPAIR_CNT_W-1:0] next_threshold;
  logic [WINDOW_W-1:0] next_window;
  logic [FRAME_W*SEL_W-1:0] next_sel;

  // reference of the receiver
  logic [15:0] single[FRAME_W];
  int lane_of[FRAME_W];
  int next_lane_of[FRAME_W];
  int expect_seq;
  logic error_state;
  int repair[LANES];
  int window_count;
  int lane_pipe[2];
  logic clear_pipe[2];

  logic exp_fo_valid;
  logic [LINK_W-1:0] exp_link;
  logic [D2D_NUM_VC-1:0] exp_credit;
  logic exp_ack_valid;
  logic [SEQ_W-1:0] exp_ack;
  logic exp_nak;
  logic exp_nak_req;
  logic exp_bad;
  logic exp_good;

  // results
  int passed;
  int failed;
  int cycle;
  int cov_flit;
  int cov_credit;
  int cov_both;
  int cov_behind;
  int cov_ahead;
  int cov_idle;
  int cov_bad;
  int cov_nak;
  int cov_wrap;
  int cov_reserved;
  int cov_counted;
  int cov_uncounted;
  int cov_saturated;
  int cov_clear;
  int cov_clear_meets;
  int cov_at_thr;
  int cov_thr_never;
  int cov_off_rx_en;
  int cov_off_down;
  int cov_off_run;
  int cov_reset_first;
  logic [FRAME_W-1:0] cov_position;

  task automatic check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 20) $error("cycle %0d: %s", cycle, what);
    end
  endtask

  task automatic model_reset();
    expect_seq   = 0;
    error_state  = 1'b0;
    window_count = 0;
    for (int lane = 0; lane < LANES; lane++) repair[lane] = 0;
    lane_pipe[0] = -1;
    lane_pipe[1] = -1;
    clear_pipe[0] = 1'b0;
    clear_pipe[1] = 1'b0;
    exp_fo_valid = 1'b0;
    exp_credit = '0;
    exp_ack_valid = 1'b0;
    exp_nak = 1'b0;
    exp_nak_req = 1'b0;
    exp_bad = 1'b0;
    exp_good = 1'b0;
  endtask

  // the logical lane whose flip alone gives this syndrome
  function automatic int decode(logic [15:0] syndrome);
    for (int position = 0; position < FRAME_W; position++) begin
      if (single[position] == syndrome) return position;
    end
    return -1;
  endfunction

  // one cycle of the receiver table on the inputs now driven
  task automatic model_step();
    logic take;
    logic [15:0] syndrome;
    logic good;
    logic bad;
    logic sequenced;
    int distance;
    logic deliver;
    logic ahead;
    logic window_end;
    int position;
    int lane;
    frame_t frame;

    frame = ln_rx_frame;
    take = run && lc_rx_en && !lc_down;
    syndrome = syndrome_of(frame);
    good = take && syndrome == 16'h0;
    bad = take && syndrome != 16'h0;
    sequenced = frame[FR_BODY_LO+BD_FV] || frame[FR_BODY_LO+BD_CR_VALID];
    distance = (int'(frame[FR_SEQ_HI:FR_SEQ_LO]) - expect_seq + SPACE) % SPACE;
    deliver = good && sequenced && distance == 0;
    ahead = good && sequenced && distance != 0 && distance < HALF;

    if (!take && !lc_rx_en) cov_off_rx_en++;
    else if (!take && lc_down) cov_off_down++;
    else if (!take) cov_off_run++;

    exp_fo_valid = deliver && frame[FR_BODY_LO+BD_FV];
    exp_link = frame[FR_BODY_LO+BD_LINK_LO+:LINK_W];
    exp_credit = '0;
    if (deliver && frame[FR_BODY_LO+BD_CR_VALID]) begin
      exp_credit[frame[FR_BODY_LO+BD_CR_VC_LO+:D2D_VC_W]] = 1'b1;
    end
    exp_ack_valid = good;
    exp_ack = frame[FR_ACK_HI:FR_ACK_LO];
    exp_nak = good && frame[FR_NAK];
    exp_nak_req = bad || ahead;
    exp_bad = bad;
    exp_good = good;

    if (deliver) begin
      if (frame[FR_BODY_LO+BD_FV] && frame[FR_BODY_LO+BD_CR_VALID]) cov_both++;
      else if (frame[FR_BODY_LO+BD_FV]) cov_flit++;
      else cov_credit++;
      if (expect_seq == SPACE - 1) cov_wrap++;
      if (RESERVED_W > 0 && frame[FRAME_W-1:FR_USED] != '0) cov_reserved++;
      expect_seq = (expect_seq + 1) % SPACE;
    end
    if (good && sequenced && !deliver && !ahead) cov_behind++;
    if (ahead) cov_ahead++;
    if (good && !sequenced) cov_idle++;
    if (bad) cov_bad++;
    if (good && frame[FR_NAK]) cov_nak++;
    if (bad || ahead) error_state = 1'b1;
    else if (deliver) error_state = 1'b0;

    // the repair counters see a frame's decode and window clear three cycles after its check
    if (clear_pipe[1]) begin
      if (lane_pipe[1] >= 0) cov_clear_meets++;
      cov_clear++;
      for (int index = 0; index < LANES; index++) repair[index] = 0;
    end else if (lane_pipe[1] >= 0 && repair[lane_pipe[1]] < COUNT_MAX) begin
      repair[lane_pipe[1]]++;
    end else if (lane_pipe[1] >= 0) begin
      cov_saturated++;
    end

    window_end = 1'b0;
    if (take) begin
      window_end   = rg_repair_window != '0 && window_count + 1 >= int'(rg_repair_window);
      window_count = window_end ? 0 : window_count + 1;
    end
    lane = -1;
    if (bad) begin
      position = decode(syndrome);
      if (position >= 0) begin
        lane = lane_of[position];
        cov_position[position] = 1'b1;
        cov_counted++;
      end else begin
        cov_uncounted++;
      end
    end
    lane_pipe[1]  = lane_pipe[0];
    clear_pipe[1] = clear_pipe[0];
    lane_pipe[0]  = lane;
    clear_pipe[0] = window_end;
  endtask

  task automatic check_outputs();
    int wrong;
    logic [LANES-1:0] at_thr;

    check(fo_valid === exp_fo_valid, $sformatf("fo_valid %b, expected %b", fo_valid, exp_fo_valid));
    if (exp_fo_valid) check(fo_link === exp_link, "fo_link differs from the frame's link fields");
    check(rx_co_credit === exp_credit, $sformatf(
          "rx_co_credit %b, expected %b", rx_co_credit, exp_credit));
    check(rx_ack_valid === exp_ack_valid, $sformatf(
          "rx_ack_valid %b, expected %b", rx_ack_valid, exp_ack_valid));
    if (exp_ack_valid)
      check(rx_ack_seq === exp_ack, $sformatf("rx_ack_seq %0d, expected %0d", rx_ack_seq, exp_ack));
    check(rx_nak === exp_nak, $sformatf("rx_nak %b, expected %b", rx_nak, exp_nak));
    check(rx_ack_e === SEQ_W'(expect_seq - 1), $sformatf(
          "rx_ack_e %0d, expected %0d", rx_ack_e, SEQ_W'(expect_seq - 1)));
    check(rx_nak_req === exp_nak_req, $sformatf(
          "rx_nak_req %b, expected %b", rx_nak_req, exp_nak_req));
    check(rx_bad === exp_bad && rx_good === exp_good, $sformatf(
          "rx_bad %b rx_good %b, expected %b %b", rx_bad, rx_good, exp_bad, exp_good));
    check(rx_err_state === error_state, $sformatf(
          "rx_err_state %b, expected %b", rx_err_state, error_state));
    check(
        {rx_ev_good, rx_ev_bad, rx_ev_flit, rx_ev_nak} === {exp_good, exp_bad, exp_fo_valid, exp_nak},
        "counter events do not follow the frame");

    wrong = -1;
    for (int lane = 0; lane < LANES; lane++) begin
      if (rx_repair_cnt[lane*REPAIR_CNT_W+:REPAIR_CNT_W] !== REPAIR_CNT_W'(repair[lane])) begin
        wrong = lane;
      end
      at_thr[lane] = rg_repair_threshold != '0 && repair[lane] >= int'(rg_repair_threshold);
      if (at_thr[lane]) cov_at_thr++;
      if (rg_repair_threshold == '0 && repair[lane] > 0) cov_thr_never++;
    end
    check(wrong < 0, $sformatf(
          "lane %0d repair count %0d, expected %0d",
          wrong,
          wrong < 0 ? 0 : rx_repair_cnt[wrong*REPAIR_CNT_W+:REPAIR_CNT_W],
          wrong < 0 ? 0 : repair[wrong]
          ));
    check(rx_at_thr === at_thr, "rx_at_thr differs from the counters against the threshold");
  endtask

  // one cycle: check the outputs of the last edge, then drive the frame and the next inputs
  task automatic step(frame_t frame);
    @(negedge clk);
    cycle++;
    if (rst_n) check_outputs();
    run = next_run;
    lc_rx_en = next_rx_en;
    lc_down = next_down;
    rg_repair_threshold = next_threshold;
    rg_repair_window = next_window;
    ln_rx_sel = next_sel;
    lane_of = next_lane_of;
    ln_rx_frame = frame;
    if (rst_n) model_step();
  endtask

  // frames of each kind, in the reference's current sequence
  function automatic fields_t idle_fields();
    fields_t fields;
    fields.ack = SEQ_W'($urandom);
    fields.nak = 1'(chance(20));
    fields.seq = '0;
    fields.cr_valid = 1'b0;
    fields.cr_vc = '0;
    fields.fv = 1'b0;
    fields.link = '0;
    fields.reserved = '0;
    return fields;
  endfunction

  function automatic fields_t sequenced_fields(int offset);
    fields_t fields;
    int kind;
    fields = idle_fields();
    kind = $urandom_range(2);
    fields.seq = SEQ_W'(expect_seq + offset);
    fields.fv = kind != 1;
    fields.cr_valid = kind != 0;
    fields.cr_vc = D2D_VC_W'($urandom);
    fields.link = random_link();
    return fields;
  endfunction

  function automatic frame_t frame_in_order();
    return build(sequenced_fields(0));
  endfunction

  function automatic frame_t frame_behind();
    return build(sequenced_fields(HALF + $urandom_range(HALF - 1)));
  endfunction

  function automatic frame_t frame_ahead();
    return build(sequenced_fields(1 + $urandom_range(HALF - 2)));
  endfunction

  function automatic frame_t frame_idle();
    return build(idle_fields());
  endfunction

  function automatic frame_t frame_any_good();
    int pick;
    pick = $urandom_range(3);
    case (pick)
      0: return frame_in_order();
      1: return frame_behind();
      2: return frame_ahead();
      default: return frame_idle();
    endcase
  endfunction

  function automatic frame_t flipped(frame_t frame, int position);
    frame_t bad_frame;
    bad_frame = frame;
    bad_frame[position] = ~bad_frame[position];
    return bad_frame;
  endfunction

  // selects from a failed-lane map: logical lane l of a group rides its l-th working lane
  task automatic new_map(int failures);
    for (int group = 0; group < LANE_GROUPS; group++) begin
      logic [GROUP_LANES-1:0] dead;
      int logical;
      dead = '0;
      for (int count = 0; count < failures; count++) dead[$urandom_range(GROUP_LANES-1)] = 1'b1;
      logical = 0;
      for (int place = 0; place < GROUP_LANES; place++) begin
        if (!dead[place] && logical < GROUP_LOGICAL) begin
          int position;
          position = group * GROUP_LOGICAL + logical;
          next_lane_of[position] = group * GROUP_LANES + place;
          next_sel[position*SEL_W+:SEL_W] = SEL_W'(place - logical);
          logical++;
        end
      end
    end
  endtask

  // any select of 0 to GROUP_SPARES on each logical lane
  task automatic scrambled_map();
    for (int position = 0; position < FRAME_W; position++) begin
      int shift;
      shift = $urandom_range(GROUP_SPARES);
      next_lane_of[position] = (position / GROUP_LOGICAL) * GROUP_LANES +
          position % GROUP_LOGICAL + shift;
      next_sel[position*SEL_W+:SEL_W] = SEL_W'(shift);
    end
  endtask

  // The selects change only while the receiver is off and no decode is pending.
  task automatic change_map(int mode);
    logic rx_en;
    rx_en = next_rx_en;
    next_rx_en = 1'b0;
    step(frame_idle());
    if (mode == 0) new_map(0);
    else if (mode == 1) new_map($urandom_range(GROUP_SPARES));
    else scrambled_map();
    step(frame_idle());
    next_rx_en = rx_en;
  endtask

  task automatic reset_unit(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    model_reset();
    for (int count = 0; count < cycles; count++) begin
      #1;
      check_outputs();
      @(negedge clk);
      cycle++;
    end
  endtask

  // release in a negative half cycle, so that the first cycle after reset carries a frame
  task automatic release_unit(frame_t frame);
    run = 1'b1;
    lc_rx_en = next_rx_en;
    lc_down = next_down;
    rg_repair_threshold = next_threshold;
    rg_repair_window = next_window;
    ln_rx_sel = next_sel;
    lane_of = next_lane_of;
    ln_rx_frame = frame;
    rst_n = 1'b1;
    model_step();
  endtask

  // receiver table rows and the acknowledgment
  task automatic test_table();
    fields_t fields;
    for (int round = 0; round < 4; round++) begin
      step(frame_in_order());
      step(frame_idle());
      step(frame_behind());
      step(frame_in_order());
      step(frame_ahead());
      step(flipped(frame_in_order(), $urandom_range(FRAME_W - 1)));
      step(frame_in_order());
      fields = sequenced_fields(0);
      fields.fv = 1'b1;
      fields.cr_valid = 1'b1;
      fields.nak = 1'b1;
      step(build(fields));
      fields = sequenced_fields(0);
      fields.fv = 1'b0;
      fields.cr_valid = 1'b1;
      step(build(fields));
      fields = sequenced_fields(0);
      fields.fv = 1'b1;
      fields.cr_valid = 1'b0;
      step(build(fields));
      if (RESERVED_W > 0) begin
        fields = sequenced_fields(0);
        for (int position = FR_USED; position < FRAME_W; position++) begin
          fields.reserved[position] = 1'b1;
        end
        step(build(fields));
      end
    end
  endtask

  // E around the sequence space, with the edges of the ahead and behind halves
  task automatic test_wrap();
    for (int count = 0; count < 3 * SPACE + 5; count++) begin
      step(frame_in_order());
      if (count % 5 == 0) step(build(sequenced_fields(HALF - 1)));
      if (count % 5 == 1) step(build(sequenced_fields(HALF)));
      if (count % 5 == 2) step(build(sequenced_fields(SPACE - 1)));
      if (count % 5 == 3) step(build(sequenced_fields(1)));
    end
  endtask

  // every frame bit flipped alone, under three maps
  task automatic test_single_bits();
    next_window = '0;
    for (int mode = 0; mode < 3; mode++) begin
      change_map(mode);
      for (int position = 0; position < FRAME_W; position++) begin
        frame_t frame;
        frame = flipped(frame_any_good(), position);
        if (decode(syndrome_of(frame)) != position)
          $fatal(1, "testbench syndrome table misses bit %0d", position);
        step(frame);
        step(frame_in_order());
      end
    end
  endtask

  // two flipped bits never count
  task automatic test_double_bits();
    int first;
    int second;
    change_map(1);
    for (int count = 0; count < 4 * FRAME_W; count++) begin
      frame_t frame;
      first  = $urandom_range(FRAME_W - 1);
      second = (first + 1 + $urandom_range(FRAME_W - 2)) % FRAME_W;
      frame  = flipped(flipped(frame_any_good(), first), second);
      if (decode(syndrome_of(frame)) >= 0)
        $fatal(1, "testbench decodes bits %0d and %0d as one", first, second);
      step(frame);
    end
    // all-zero and all-one frames count nowhere either
    step('0);
    step('1);
  endtask

  // one lane to its maximum and past it
  task automatic test_saturation();
    int position;
    next_window = '0;
    next_threshold = REPAIR_CNT_W'(COUNT_MAX);
    change_map(1);
    position = $urandom_range(FRAME_W - 1);
    for (int count = 0; count < COUNT_MAX + 20; count++) begin
      step(flipped(frame_any_good(), position));
      if (count % 7 == 0) step(flipped(frame_any_good(), $urandom_range(FRAME_W - 1)));
    end
    repeat (4) step(frame_idle());
    check(int'(rx_repair_cnt[lane_of[position]*REPAIR_CNT_W+:REPAIR_CNT_W]) == COUNT_MAX,
          "hammered lane is not at its maximum");
    check(rx_at_thr[lane_of[position]] === 1'b1, "hammered lane is not at a threshold of 255");
    next_threshold = '0;
    repeat (2) step(frame_idle());
  endtask

  // window clears, a clear meeting an increment, and a window lowered under the count
  task automatic test_window();
    int position;
    change_map(1);
    for (int window = 1; window <= 9; window++) begin
      next_window = WINDOW_W'(window);
      for (int count = 0; count < 6 * window + 3; count++) begin
        if (chance(50)) step(flipped(frame_any_good(), $urandom_range(FRAME_W - 1)));
        else step(frame_any_good());
      end
    end

    // the frame that completes the window carries a single-bit error: the clear wins
    next_window = 24'd1;
    step(frame_idle());
    next_window = 24'd5;
    repeat (4) step(frame_in_order());
    step(flipped(frame_any_good(), position));
    repeat (4) step(frame_idle());
    check(rx_repair_cnt == '0, "single-bit error of a window's last frame was counted");

    // a window lowered below the count clears at the next frame
    position = $urandom_range(FRAME_W - 1);
    next_window = '0;
    repeat (30) step(flipped(frame_any_good(), position));
    next_window = 24'd3;
    step(frame_idle());
    repeat (3) step(frame_idle());
    check(rx_repair_cnt == '0, "lowered window did not clear at the next frame");

    // a window of 0 never clears
    next_window = '0;
    repeat (3 * SPACE) step(flipped(frame_any_good(), position));
    repeat (600) step(frame_any_good());
    check(rx_repair_cnt[lane_of[position]*REPAIR_CNT_W+:REPAIR_CNT_W] != '0,
          "a window of 0 cleared the counters");
  endtask

  // thresholds of 0, 1, a middle value and the maximum
  task automatic test_threshold();
    next_window = '0;
    change_map(2);
    for (int round = 0; round < 4; round++) begin
      case (round)
        0: next_threshold = '0;
        1: next_threshold = 8'd1;
        2: next_threshold = 8'd3;
        default: next_threshold = 8'd255;
      endcase
      for (int count = 0; count < 40; count++) begin
        step(flipped(frame_any_good(), $urandom_range(GROUP_LOGICAL - 1)));
        step(frame_any_good());
      end
    end
    next_window = 24'd1;
    step(frame_idle());
    next_window = '0;
    repeat (4) step(frame_idle());
  endtask

  // the receiver off, in DOWN, and before run
  task automatic test_off();
    for (int mode = 0; mode < 3; mode++) begin
      next_rx_en = mode != 0;
      next_down  = mode == 1;
      next_run   = mode != 2;
      for (int count = 0; count < 30; count++) begin
        if (chance(30)) step(flipped(frame_in_order(), $urandom_range(FRAME_W - 1)));
        else if (chance(50)) step(frame_in_order());
        else step(frame_any_good());
      end
      next_rx_en = 1'b1;
      next_down  = 1'b0;
      next_run   = 1'b1;
      repeat (3) step(frame_in_order());
    end
  endtask

  // reset in mid-traffic, with a frame in the first cycle after it
  task automatic test_reset();
    fields_t fields;
    repeat (10)
      step(chance(50) ? frame_in_order() : flipped(frame_in_order(), $urandom_range(FRAME_W - 1)));
    reset_unit(3);
    fields = sequenced_fields(0);
    fields.seq = '0;
    fields.fv = 1'b1;
    release_unit(build(fields));
    cov_reset_first++;
    repeat (5) step(frame_in_order());
  endtask

  // random mix of everything
  task automatic test_random(int cycles);
    for (int count = 0; count < cycles; count++) begin
      frame_t frame;
      int pick;
      if (count % 500 == 0) begin
        next_window = chance(30) ? '0 : WINDOW_W'($urandom_range(60, 1));
        next_threshold = chance(20) ? '0 : REPAIR_CNT_W'($urandom_range(12, 1));
      end
      if (chance(1)) change_map($urandom_range(2));
      next_rx_en = chance(95);
      next_down = chance(2);
      next_run = chance(99);
      pick = $urandom_range(99);
      if (pick < 40) frame = frame_in_order();
      else if (pick < 48) frame = frame_behind();
      else if (pick < 56) frame = frame_ahead();
      else if (pick < 70) frame = frame_idle();
      else if (pick < 82) frame = flipped(frame_any_good(), $urandom_range(FRAME_W - 1));
      else if (pick < 88) begin
        frame = flipped(frame_any_good(), $urandom_range(FRAME_W - 1));
        frame = flipped(frame, $urandom_range(FRAME_W - 1));
      end else if (pick < 92) frame = chance(50) ? '0 : '1;
      else if (pick < 96) begin
        for (int position = 0; position < FRAME_W; position++) frame[position] = 1'($urandom);
      end else begin
        frame = frame_any_good();
        for (int position = FR_USED; position < FRAME_W; position++) frame[position] = 1'($urandom);
        frame = seal(frame);
      end
      step(frame);
      if (count % 3000 == 1500) begin
        reset_unit($urandom_range(3, 1));
        release_unit(chance(50) ? frame_in_order() : frame_any_good());
        cov_reset_first++;
      end
    end
    next_rx_en = 1'b1;
    next_down  = 1'b0;
    next_run   = 1'b1;
  endtask

  initial begin
    frame_t ones;
    passed = 0;
    failed = 0;
    cycle = 0;
    cov_flit = 0;
    cov_credit = 0;
    cov_both = 0;
    cov_behind = 0;
    cov_ahead = 0;
    cov_idle = 0;
    cov_bad = 0;
    cov_nak = 0;
    cov_wrap = 0;
    cov_reserved = 0;
    cov_counted = 0;
    cov_uncounted = 0;
    cov_saturated = 0;
    cov_clear = 0;
    cov_clear_meets = 0;
    cov_at_thr = 0;
    cov_thr_never = 0;
    cov_off_rx_en = 0;
    cov_off_down = 0;
    cov_off_run = 0;
    cov_reset_first = 0;
    cov_position = '0;

    // syndromes of single flips, by linearity against the all-zero frame
    for (int position = 0; position < FRAME_W; position++) begin
      frame_t frame;
      frame = '0;
      frame[position] = 1'b1;
      single[position] = syndrome_of(frame) ^ syndrome_of('0);
    end
    ones = '1;
    if (FRAME_W == 176) begin
      check(frame_crc('0) == 16'h0947 && frame_crc(ones) == 16'hba15,
            "testbench CRC differs from the all-zero and all-one values of the frame format");
    end

    // reset from a random start, with the selects of an unrepaired link
    rst_n = 1'b0;
    run = 1'b0;
    ln_rx_frame = '0;
    lc_rx_en = 1'b0;
    lc_down = 1'b0;
    next_run = 1'b1;
    next_rx_en = 1'b1;
    next_down = 1'b0;
    next_threshold = REPAIR_CNT_W'(THRESHOLD);
    next_window = '0;
    new_map(0);
    rg_repair_threshold = next_threshold;
    rg_repair_window = next_window;
    ln_rx_sel = next_sel;
    lane_of = next_lane_of;
    model_reset();
    repeat (3) @(negedge clk);
    check(
        fo_valid === 1'b0 && rx_co_credit === '0 && rx_nak_req === 1'b0 && rx_ack_e === '1 &&
              rx_repair_cnt === '0 && rx_err_state === 1'b0,
        "outputs in reset");
    release_unit(frame_idle());

    test_table();
    test_wrap();
    test_single_bits();
    test_double_bits();
    test_saturation();
    test_window();
    test_threshold();
    test_off();
    test_reset();
    test_random(RANDOM_CYCLES);
    repeat (4) step(frame_idle());

    check(cov_flit > 0 && cov_credit > 0 && cov_both > 0, "a kind of delivery never happened");
    check(cov_behind > 0 && cov_ahead > 0 && cov_idle > 0 && cov_bad > 0,
          "a row of the receiver table never happened");
    check(cov_nak > 0, "no good frame carried a NAK");
    check(cov_wrap >= 3, "E did not wrap three times");
    check(RESERVED_W == 0 || cov_reserved > 0, "no frame with reserved bits set was delivered");
    check(&cov_position, "a frame bit was never decoded as a single-bit error");
    check(cov_uncounted > 0, "no bad frame was left uncounted");
    check(cov_saturated > 0, "no counter met its maximum");
    check(cov_clear > 0 && cov_clear_meets > 0, "no window clear, or none that met an increment");
    check(cov_at_thr > 0 && cov_thr_never > 0, "a threshold case never happened");
    check(cov_off_rx_en > 0 && cov_off_down > 0 && cov_off_run > 0,
          "frames never arrived with the receiver off, in DOWN or before run");
    check(cov_reset_first > 1, "no frame in the first cycle after a reset");

    $display("deliveries %0d flit, %0d credit, %0d both; behind %0d, ahead %0d, idle %0d, bad %0d",
             cov_flit, cov_credit, cov_both, cov_behind, cov_ahead, cov_idle, cov_bad);
    $display("decoded %0d, uncounted %0d, saturated %0d, clears %0d (%0d met an increment)",
             cov_counted, cov_uncounted, cov_saturated, cov_clear, cov_clear_meets);
    if (failed != 0) $fatal(1, "%0d passed, %0d failed", passed, failed);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
