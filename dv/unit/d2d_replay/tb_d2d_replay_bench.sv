module tb_d2d_replay_bench #(
    parameter int FLIT_W = 8,
    parameter int SEQ_W = 3,
    parameter int LANES = 56,
    parameter int LANE_GROUPS = 2,
    parameter int GROUP_SPARES = 2,
    parameter int REPLAY_DEPTH = 4,
    parameter string NAME = "small"
) (
    clk,
    done,
    passed,
    failed
);

  `include "bn_d2d_defs.vh"

  localparam int WIN_W = $clog2(REPLAY_DEPTH) + 1;
  localparam int SEQ_SPACE = 1 << SEQ_W;
  localparam int GUARD_CYCLES = ACTIVE_GUARD;

  // link controller model
  localparam int LINK_TRAIN = 0;
  localparam int LINK_GUARD = 1;
  localparam int LINK_ACTIVE = 2;
  localparam int LINK_DOWN = 3;

  input logic clk;
  output logic done;
  output logic [31:0] passed;
  output logic [31:0] failed;

  logic rst_n;
  logic tq_flit_valid;
  logic [LINK_W-1:0] tq_flit_link;
  logic tq_cr_valid;
  logic [D2D_VC_W-1:0] tq_cr_vc;
  logic [SEQ_W-1:0] rx_ack_e;
  logic lc_active;
  logic lc_enter_active;
  logic lc_down;
  logic [RTO_W-1:0] rg_replay_timeout;
  logic [HOLDOFF_W-1:0] rg_nak_holdoff;
  logic [REWINDS_W-1:0] rg_retrain_rewinds;
  logic path_on;

  wire tx_flit_take;
  wire tx_cr_take;
  wire rx_ack_valid;
  wire [SEQ_W-1:0] rx_ack_seq;
  wire rx_nak;
  wire rx_nak_req;
  wire [FRAME_W-1:0] tx_frame_f1;
  wire tx_retrain_req;
  wire [NUM_EPOCHS-1:0] tx_epoch_held;
  wire [WIN_W-1:0] tx_window;
  wire tx_rewinding;
  wire [WIN_W-1:0] tx_ev_drop;
  wire tx_ev_frame;
  wire tx_ev_flit;
  wire tx_ev_nak;
  wire tx_ev_rewind;
  wire tx_ev_timeout;

  // far end knobs
  int fwd_err_rate;
  int burst_rate;
  int burst_max;
  int ret_err_rate;
  logic drop_nak;
  logic hold_acks;
  logic corrupt_req;
  logic stale_valid;
  logic [SEQ_W-1:0] stale_ack;
  int stale_rate;
  int far_pending;
  int far_passed;
  int far_failed;

  bn_d2d_tx #(
      .FLIT_W      (FLIT_W),
      .SEQ_W       (SEQ_W),
      .LANES       (LANES),
      .LANE_GROUPS (LANE_GROUPS),
      .GROUP_SPARES(GROUP_SPARES),
      .REPLAY_DEPTH(REPLAY_DEPTH)
  ) u_tx (
      .clk               (clk),
      .rst_n             (rst_n),
      .run               (rst_n),
      .tq_flit_valid     (tq_flit_valid),
      .tq_flit_link      (tq_flit_link),
      .tq_cr_valid       (tq_cr_valid),
      .tq_cr_vc          (tq_cr_vc),
      .tx_flit_take      (tx_flit_take),
      .tx_cr_take        (tx_cr_take),
      .rx_ack_valid      (rx_ack_valid),
      .rx_ack_seq        (rx_ack_seq),
      .rx_nak            (rx_nak),
      .rx_ack_e          (rx_ack_e),
      .rx_nak_req        (rx_nak_req),
      .lc_active         (lc_active),
      .lc_enter_active   (lc_enter_active),
      .lc_down           (lc_down),
      .rg_replay_timeout (rg_replay_timeout),
      .rg_nak_holdoff    (rg_nak_holdoff),
      .rg_retrain_rewinds(rg_retrain_rewinds),
      .tx_frame_f1       (tx_frame_f1),
      .tx_retrain_req    (tx_retrain_req),
      .tx_epoch_held     (tx_epoch_held),
      .tx_window         (tx_window),
      .tx_rewinding      (tx_rewinding),
      .tx_ev_drop        (tx_ev_drop),
      .tx_ev_frame       (tx_ev_frame),
      .tx_ev_flit        (tx_ev_flit),
      .tx_ev_nak         (tx_ev_nak),
      .tx_ev_rewind      (tx_ev_rewind),
      .tx_ev_timeout     (tx_ev_timeout)
  );

  tb_d2d_replay_far #(
      .FLIT_W      (FLIT_W),
      .SEQ_W       (SEQ_W),
      .LANES       (LANES),
      .LANE_GROUPS (LANE_GROUPS),
      .GROUP_SPARES(GROUP_SPARES),
      .REPLAY_DEPTH(REPLAY_DEPTH),
      .NAME        (NAME)
  ) u_far (
      .clk         (clk),
      .rst_n       (rst_n),
      .path_on     (path_on),
      .tx_frame_f1 (tx_frame_f1),
      .tx_flit_take(tx_flit_take),
      .tq_flit_link(tq_flit_link),
      .tx_cr_take  (tx_cr_take),
      .tq_cr_vc    (tq_cr_vc),
      .fwd_err_rate(fwd_err_rate),
      .burst_rate  (burst_rate),
      .burst_max   (burst_max),
      .ret_err_rate(ret_err_rate),
      .drop_nak    (drop_nak),
      .hold_acks   (hold_acks),
      .corrupt_req (corrupt_req),
      .stale_valid (stale_valid),
      .stale_ack   (stale_ack),
      .rx_ack_valid(rx_ack_valid),
      .rx_ack_seq  (rx_ack_seq),
      .rx_nak      (rx_nak),
      .rx_nak_req  (rx_nak_req),
      .pending     (far_pending),
      .passed      (far_passed),
      .failed      (far_failed)
  );

  int now;
  int own_passed;
  int own_failed;

  assign passed = own_passed + far_passed;
  assign failed = own_failed + far_failed;

  task automatic check(bit ok, string what);
    if (ok) begin
      own_passed++;
    end else begin
      own_failed++;
      if (own_failed <= 20) $error("%s cycle %0d: %s", NAME, now, what);
    end
  endtask

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  // reference of the sender rules: the window as a queue, oldest frame first
  typedef struct packed {
    logic [31:0] sent;
    logic [SEQ_W-1:0] seq;
    logic [BODY_W-1:0] body;
  } frame_rec_t;

  frame_rec_t m_window[$];
  logic [SEQ_W-1:0] m_send;
  bit m_rewind;
  int m_replay_pos;
  int m_holdoff;
  bit m_holdoff_trained;
  int m_timer;
  int m_rewinds;
  bit m_down_seen;

  // what the sender's registers must show after the next edge
  bit e_frame_valid;
  logic [FRAME_W-1:0] e_frame;
  bit e_ev_flit;
  bit e_ev_nak;
  bit e_ev_rewind;
  bit e_ev_timeout;
  bit e_retrain;

  // coverage of the rules
  int cov_rewinds;
  int cov_timeouts;
  int cov_nak_ignored;
  int cov_rewind_in_rewind;
  int cov_window_full;
  int cov_wraps;
  int cov_retrains;
  int cov_drops;
  int cov_enter_early;
  int cov_enter_late;
  int cov_ack_passed_replay;
  int cov_first_cycle_offer;
  int cov_stale_acks;
  int cov_ack_at_replay;
  int cov_timeout_emptied;
  int cov_holdoff_frozen;
  int cov_nak_inactive;
  int nak_round_trip;
  int measured_round_trip;

  task automatic model_reset();
    m_window.delete();
    m_send = '0;
    m_rewind = 0;
    m_replay_pos = 0;
    m_holdoff = 0;
    m_holdoff_trained = 0;
    m_timer = 0;
    m_rewinds = 0;
    m_down_seen = 0;
    e_frame_valid = 0;
    e_ev_flit = 0;
    e_ev_nak = 0;
    e_ev_rewind = 0;
    e_ev_timeout = 0;
    e_retrain = 0;
  endtask

  function automatic logic [FRAME_W-1:0] frame_of(logic [BODY_W-1:0] body, logic [SEQ_W-1:0] seq,
                                                  logic nak, logic [SEQ_W-1:0] ack);
    logic [FRAME_W-1:0] frame;
    frame = '0;
    frame[FR_ACK_HI:FR_ACK_LO] = ack;
    frame[FR_NAK] = nak;
    frame[FR_SEQ_HI:FR_SEQ_LO] = seq;
    frame[FR_BODY_LO+:BODY_W] = body;
    return frame;
  endfunction

  function automatic int window_flits();
    int count = 0;
    foreach (m_window[i]) count += m_window[i].body[BD_FV];
    return count;
  endfunction

  function automatic logic [NUM_EPOCHS-1:0] window_epochs();
    logic [NUM_EPOCHS-1:0] held = '0;
    foreach (m_window[i]) begin
      if (m_window[i].body[BD_FV]) held[m_window[i].body[BD_LINK_LO+LK_EPOCH]] = 1'b1;
    end
    return held;
  endfunction

  // registered outputs, against the reference after the edge
  task automatic check_registered();
    check(int'(tx_window) == m_window.size(), "window size");
    check(tx_rewinding == m_rewind, "rewinding flag");
    check(tx_epoch_held == window_epochs(), "epoch flags");
    check(tx_ev_frame == e_frame_valid, "frame event");
    check(tx_ev_flit == e_ev_flit, "flit event");
    check(tx_ev_nak == e_ev_nak, "NAK event");
    check(tx_ev_rewind == e_ev_rewind, "rewind event");
    check(tx_ev_timeout == e_ev_timeout, "timeout event");
    check(tx_retrain_req == e_retrain, "retrain request");
    if (e_frame_valid) begin
      check(tx_frame_f1[FRAME_W-1:CRC_W] == e_frame[FRAME_W-1:CRC_W], "frame fields");
      if (tx_frame_f1[FRAME_W-1:CRC_W] != e_frame[FRAME_W-1:CRC_W] && own_failed <= 20) begin
        $display("%s cycle %0d: frame %h, expected %h", NAME, now, tx_frame_f1, e_frame);
      end
    end
    if (int'(tx_window) == REPLAY_DEPTH) cov_window_full++;
    if (tx_retrain_req) cov_retrains++;
  endtask

  // one cycle of the sender rules, from the inputs of this cycle
  task automatic model_step();
    int count;
    int count_acked;
    int acked;
    bit hit;
    bit on;
    bit nak_trigger;
    bit timeout;
    bit trigger;
    bit start;
    bit replay;
    bit new_ok;
    bit flit_take;
    bit cr_take;
    logic [SEQ_W-1:0] seq;
    logic [BODY_W-1:0] body;
    int rewinds_base;

    // the count dropped in DOWN is that of the window before this cycle
    check(int'(tx_ev_drop) == ((lc_down && !m_down_seen) ? window_flits() : 0), "dropped flits");
    if (tx_ev_drop != 0) cov_drops++;

    count = m_window.size();
    hit   = 0;
    acked = 0;
    if (rx_ack_valid) begin
      foreach (m_window[i]) begin
        if (!hit && m_window[i].seq == rx_ack_seq) begin
          hit   = 1;
          acked = i + 1;
        end
      end
    end
    if (hit) begin
      repeat (acked) void'(m_window.pop_front());
      if (m_rewind && m_replay_pos < acked) cov_ack_passed_replay++;
      if (m_rewind && m_replay_pos == acked) cov_ack_at_replay++;
      m_replay_pos = (m_replay_pos > acked) ? m_replay_pos - acked : 0;
    end

    count_acked = m_window.size();

    on = lc_active && !lc_down;
    nak_trigger = on && rx_nak && m_holdoff == 0;
    timeout = on && m_timer >= (rg_replay_timeout == 0 ? 1 << RTO_W : int'(rg_replay_timeout));
    trigger = nak_trigger || timeout || lc_enter_active;
    start = trigger && m_window.size() > 0 && !lc_down;
    if (on && rx_nak && m_holdoff != 0 && m_window.size() > 0) cov_nak_ignored++;
    if (start && m_rewind) cov_rewind_in_rewind++;
    if (!lc_active && rx_nak && m_window.size() > 0) cov_nak_inactive++;
    if (start && lc_enter_active) begin
      if (lc_active) cov_enter_late++;
      else cov_enter_early++;
    end
    if (start) m_replay_pos = 0;
    replay = on && (start || m_rewind) && m_replay_pos < m_window.size();

    new_ok = on && !m_rewind && !trigger && count < REPLAY_DEPTH;
    flit_take = new_ok && tq_flit_valid;
    cr_take = new_ok && tq_cr_valid;
    check(tx_flit_take == flit_take, "flit take");
    check(tx_cr_take == cr_take, "credit take");

    seq  = '0;
    body = '0;
    if (replay) begin
      seq  = m_window[m_replay_pos].seq;
      body = m_window[m_replay_pos].body;
      m_replay_pos++;
    end else if (flit_take || cr_take) begin
      body[BD_CR_VALID] = cr_take;
      if (cr_take) body[BD_CR_VC_HI:BD_CR_VC_LO] = tq_cr_vc;
      body[BD_FV] = flit_take;
      if (flit_take) body[BD_LINK_LO+:LINK_W] = tq_flit_link;
      seq = m_send;
      m_window.push_back('{sent: now, seq: m_send, body: body});
      m_send++;
      if (m_send == 0) cov_wraps++;
    end
    e_frame = frame_of(body, seq, rx_nak_req, rx_ack_e);
    e_frame_valid = !lc_down;
    e_ev_flit = flit_take;
    e_ev_nak = !lc_down && rx_nak_req;
    e_ev_rewind = start;
    e_ev_timeout = start && timeout;
    if (start) cov_rewinds++;
    if (start && nak_trigger) nak_round_trip = now - int'(m_window[0].sent);
    if (start && timeout) cov_timeouts++;
    if (timeout && count_acked == 0) cov_timeout_emptied++;
    if (on && rx_nak && m_holdoff != 0 && m_window.size() > 0 && m_holdoff_trained) begin
      cov_holdoff_frozen++;
    end

    m_rewind = !lc_down && (lc_active || lc_enter_active) && (start || m_rewind) &&
        m_replay_pos < m_window.size();

    if (start) m_holdoff = int'(rg_nak_holdoff);
    else if (lc_active && m_holdoff > 0) m_holdoff--;
    if (start) m_holdoff_trained = 0;
    else if (!lc_active && m_holdoff > 0) m_holdoff_trained = 1;

    if (start || hit || lc_down || count_acked == 0) begin
      m_timer = 0;
    end else if (lc_active) begin
      m_timer = m_timer + 1;
    end

    rewinds_base = hit ? 0 : m_rewinds;
    e_retrain = 0;
    if (start) begin
      if (rg_retrain_rewinds != 0 && rewinds_base + 1 >= int'(rg_retrain_rewinds)) begin
        e_retrain = 1;
        m_rewinds = 0;
      end else begin
        m_rewinds = (rewinds_base + 1) % (1 << REWINDS_W);
      end
    end else begin
      m_rewinds = rewinds_base;
    end

    if (lc_down) begin
      m_window.delete();
      m_rewind = 0;
    end
    m_down_seen = lc_down;
  endtask

  // TX queue offers: each stays until it is taken, and never depends on the take
  int flit_rate;
  int credit_rate;
  bit flit_taken;
  bit credit_taken;

  task automatic update_offers();
    if (flit_taken) tq_flit_valid = 1'b0;
    if (credit_taken) tq_cr_valid = 1'b0;
    flit_taken   = 0;
    credit_taken = 0;
    if (!tq_flit_valid && chance(flit_rate)) begin
      tq_flit_valid = 1'b1;
      for (int i = 0; i < LINK_W; i++) tq_flit_link[i] = 1'($urandom);
    end
    if (!tq_cr_valid && chance(credit_rate)) begin
      tq_cr_valid = 1'b1;
      tq_cr_vc = D2D_VC_W'($urandom_range(D2D_NUM_VC - 1));
    end
  endtask

  // link controller model
  int link_state;
  int link_count;
  int train_min;
  int train_max;
  bit enter_early;
  int retrain_rate;
  bit retrain_now;
  bit down_now;

  task automatic enter_train();
    link_state = LINK_TRAIN;
    link_count = $urandom_range(train_min, train_max);
  endtask

  task automatic update_link();
    lc_enter_active = 1'b0;
    if (!rst_n) begin
      lc_active = 1'b0;
      lc_down   = 1'b0;
      path_on   = 1'b0;
      return;
    end
    if (link_state == LINK_ACTIVE && (tx_retrain_req || retrain_now || $urandom_range(
            99999
        ) < retrain_rate)) begin
      enter_train();
    end else if (down_now && link_state != LINK_DOWN) begin
      link_state = LINK_DOWN;
    end else if (link_state == LINK_TRAIN) begin
      link_count--;
      if (link_count == 0) begin
        link_state = LINK_GUARD;
        link_count = GUARD_CYCLES;
      end
    end else if (link_state == LINK_GUARD) begin
      link_count--;
      if (link_count == 0) begin
        link_state = LINK_ACTIVE;
        lc_enter_active = !enter_early;
        enter_early = !enter_early;
      end else if (link_count == 1 && enter_early) begin
        lc_enter_active = 1'b1;
      end
    end
    retrain_now = 0;
    lc_active = link_state == LINK_ACTIVE;
    lc_down = link_state == LINK_DOWN;
    path_on = link_state == LINK_GUARD || link_state == LINK_ACTIVE;
  endtask

  // the receiver's acknowledgment for the far end moves on now and then
  task automatic update_ack_e();
    if (chance(30)) rx_ack_e = rx_ack_e + 1'b1;
  endtask

  // An acknowledgment from S up to two behind A is outside the window of the next cycle, which
  // the reference already holds, so it must be ignored.
  task automatic update_stale();
    logic [SEQ_W-1:0] oldest;
    int offset;
    stale_valid = 1'b0;
    if (rst_n && path_on && chance(stale_rate)) begin
      oldest = (m_window.size() > 0) ? m_window[0].seq : m_send;
      offset = $urandom_range(m_window.size(), SEQ_SPACE - 2);
      stale_ack = oldest + SEQ_W'(offset);
      stale_valid = 1'b1;
      cov_stale_acks++;
    end
  endtask

  task automatic step();
    @(negedge clk);
    now++;
    corrupt_req = 1'b0;
    if (rst_n) check_registered();
    update_link();
    update_offers();
    update_ack_e();
    #1;
    if (rst_n) begin
      model_step();
    end else begin
      check(!tx_flit_take && !tx_cr_take, "take during reset");
    end
    flit_taken   = tx_flit_take;
    credit_taken = tx_cr_take;
    update_stale();
  endtask

  task automatic steps(int count);
    repeat (count) step();
  endtask

  task automatic quiet_channel();
    fwd_err_rate = 0;
    burst_rate = 0;
    ret_err_rate = 0;
    drop_nak = 1'b0;
    hold_acks = 1'b0;
    retrain_rate = 0;
    stale_rate = 0;
  endtask

  task automatic default_registers();
    rg_replay_timeout = RTO_W'(64);
    rg_nak_holdoff = HOLDOFF_W'(12);
    rg_retrain_rewinds = REWINDS_W'(8);
  endtask

  // reset of both ends, with offers waiting in the first cycle after it
  task automatic reset_link();
    @(negedge clk);
    rst_n = 1'b0;
    model_reset();
    link_state = LINK_TRAIN;
    lc_active = 1'b0;
    lc_enter_active = 1'b0;
    lc_down = 1'b0;
    path_on = 1'b0;
    down_now = 0;
    tq_flit_valid = 1'b1;
    tq_cr_valid = 1'b1;
    steps(3);
    @(negedge clk);
    rst_n = 1'b1;
    enter_train();
    #1;
    check(!tx_flit_take && !tx_cr_take, "take in the first cycle after reset");
    if (tq_flit_valid && tq_cr_valid) cov_first_cycle_offer++;
    model_step();
    flit_taken   = tx_flit_take;
    credit_taken = tx_cr_take;
  endtask

  // stop new traffic and errors, and wait for every flit and credit to arrive
  task automatic drain(string phase);
    int limit = 4000;
    flit_rate   = 0;
    credit_rate = 0;
    quiet_channel();
    while (limit > 0 && !(link_state == LINK_ACTIVE && m_window.size() == 0 && !tq_flit_valid &&
                          !tq_cr_valid && far_pending == 0)) begin
      step();
      limit--;
    end
    check(limit > 0, $sformatf("%s: traffic did not drain", phase));
    check(far_pending == 0, $sformatf(
          "%s: %0d flits and credits never delivered", phase, far_pending));
  endtask

  task automatic traffic(int flits, int credits);
    flit_rate   = flits;
    credit_rate = credits;
  endtask

  task automatic wait_active();
    int limit = 2000;
    do begin
      step();
      limit--;
    end while (limit > 0 && link_state != LINK_ACTIVE);
    check(limit > 0, "link never became active");
  endtask

  // random errors, bursts and retrains under full traffic
  task automatic phase_random();
    traffic(85, 60);
    fwd_err_rate = 100;
    burst_rate = 10;
    burst_max = 6;
    ret_err_rate = 50;
    retrain_rate = 40;
    stale_rate = 3;
    steps(10000);
    drain("random");
  endtask

  // F0 to F1, the TX and RX lane registers, and the far decode, whose registered request rides the
  // far F0 of cycle 4; the NAK takes the same four cycles back to the sender's inputs
  localparam int ROUND_TRIP = 8;

  // one bad frame: its NAK rewinds once, and the NAKs behind it fall in the holdoff
  task automatic phase_holdoff();
    int rewinds_before;
    traffic(90, 50);
    for (int trial = 0; trial < 6; trial++) begin
      steps(60);
      rewinds_before = cov_rewinds;
      nak_round_trip = 0;
      corrupt_req = 1'b1;
      steps(80);
      check(cov_rewinds - rewinds_before == 1, $sformatf(
            "holdoff: %0d rewinds for one bad frame", cov_rewinds - rewinds_before));
      check(nak_round_trip == ROUND_TRIP, $sformatf("round trip of %0d cycles", nak_round_trip));
      measured_round_trip = nak_round_trip;
    end
    drain("holdoff");
  endtask

  // NAKs lost on the way back: the replay timer recovers
  task automatic phase_lost_nak();
    int timeouts_before;
    traffic(90, 50);
    drop_nak = 1'b1;
    for (int trial = 0; trial < 3; trial++) begin
      steps(40);
      timeouts_before = cov_timeouts;
      corrupt_req = 1'b1;
      steps(int'(rg_replay_timeout) + 60);
      check(cov_timeouts > timeouts_before, "lost NAK: no replay timeout");
    end
    drain("lost NAK");
  endtask

  // A timer rewind just before a retrain loads the holdoff, and the entry finds the window empty,
  // so the holdoff resumes after the training and covers the NAK of a frame sent just after it.
  task automatic phase_holdoff_training();
    int timeouts_before;
    int limit;
    rg_nak_holdoff = HOLDOFF_W'(40);
    rg_replay_timeout = RTO_W'(30);
    train_min = 50;
    train_max = 50;
    traffic(90, 50);
    for (int trial = 0; trial < 3; trial++) begin
      steps(60);
      hold_acks = 1'b1;
      timeouts_before = cov_timeouts;
      limit = 300;
      while (limit > 0 && cov_timeouts == timeouts_before) begin
        step();
        limit--;
      end
      hold_acks   = 1'b0;
      retrain_now = 1;
      wait_active();
      steps(2);
      corrupt_req = 1'b1;
      steps(80);
    end
    train_min = 16;
    train_max = 48;
    drain("holdoff over training");
    default_registers();
  endtask

  // short holdoff, so that NAKs of frames in flight restart a running rewind
  task automatic phase_rewind_in_rewind();
    rg_nak_holdoff = HOLDOFF_W'(1);
    traffic(95, 50);
    for (int trial = 0; trial < 8; trial++) begin
      steps(30);
      corrupt_req = 1'b1;
      steps(2);
      corrupt_req = 1'b1;
      steps(40);
    end
    fwd_err_rate = 300;
    steps(600);
    drain("rewind in rewind");
    default_registers();
  endtask

  // Acknowledgments held back: the window fills and new frames stop. They come back at a set
  // distance from a timer rewind, so that the first one lands in the cycle of the timeout and on
  // each replay position.
  task automatic phase_window_full();
    int limit;
    rg_replay_timeout = RTO_W'(100);
    traffic(95, 50);
    for (int delay = -1; delay < REPLAY_DEPTH; delay++) begin
      if (delay > 2 && delay < REPLAY_DEPTH - 4 && delay != REPLAY_DEPTH / 2) continue;
      steps(50);
      hold_acks = 1'b1;
      steps(60);
      check(int'(tx_window) == REPLAY_DEPTH, "window not full with acknowledgments held");
      limit = 400;
      while (limit > 0 && m_timer != int'(rg_replay_timeout) - 2) begin
        step();
        limit--;
      end
      steps(delay + 1);
      hold_acks = 1'b0;
      steps(100);
    end
    drain("window full");
    default_registers();
  endtask

  // every frame lost: timer rewinds without progress until the retrain request
  task automatic phase_retrain_rewinds();
    int retrains_before;
    rg_replay_timeout  = RTO_W'(24);
    rg_retrain_rewinds = REWINDS_W'(3);
    traffic(80, 40);
    steps(50);
    retrains_before = cov_retrains;
    fwd_err_rate = 10000;
    steps(400);
    check(cov_retrains > retrains_before, "no retrain request after rewinds without progress");
    fwd_err_rate = 0;
    wait_active();
    steps(200);
    drain("retrain rewinds");
    default_registers();
  endtask

  // Retrains in mid-traffic with frames unacknowledged, both orders of the entry pulse. Frames of
  // the guard cycles are often corrupted, so that NAKs arrive before lc_active and are ignored.
  task automatic phase_training();
    traffic(85, 60);
    for (int trial = 0; trial < 12; trial++) begin
      fwd_err_rate = 50;
      steps($urandom_range(40, 160));
      retrain_now = 1;
      step();
      while (link_state == LINK_TRAIN) step();
      fwd_err_rate = 5000;
      wait_active();
      fwd_err_rate = 50;
    end
    drain("training");
  endtask

  // Registers at zero: the longest replay timeout, no holdoff, no retrain request. A NAK lost at
  // that timeout is still recovered by the timer.
  task automatic phase_zero_registers();
    int timeouts_before;
    rg_replay_timeout = '0;
    rg_nak_holdoff = '0;
    rg_retrain_rewinds = '0;
    traffic(85, 60);
    fwd_err_rate = 200;
    burst_rate = 10;
    burst_max = 4;
    steps(1500);
    fwd_err_rate = 0;
    drop_nak = 1'b1;
    steps(40);
    timeouts_before = cov_timeouts;
    corrupt_req = 1'b1;
    steps((1 << RTO_W) + 60);
    check(cov_timeouts > timeouts_before, "lost NAK at a replay timeout of 0: no replay timeout");
    drop_nak = 1'b0;
    drain("zero registers");
    default_registers();
  endtask

  // reset of both ends in mid-traffic
  task automatic phase_reset();
    traffic(85, 60);
    fwd_err_rate = 100;
    steps($urandom_range(200, 400));
    reset_link();
    wait_active();
    steps(300);
    drain("reset");
  endtask

  // DOWN from training with frames unacknowledged, then the reset that leaves it
  task automatic phase_down();
    int drops_before;
    traffic(90, 60);
    for (int trial = 0; trial < 2; trial++) begin
      wait_active();
      steps($urandom_range(100, 300));
      while (window_flits() == 0) step();
      drops_before = cov_drops;
      retrain_now  = 1;
      step();
      down_now = 1;
      steps(60);
      check(cov_drops == drops_before + 1, "DOWN did not drop the window's flits once");
      check(tx_window == 0 && tx_epoch_held == 0, "window kept in DOWN");
      reset_link();
    end
    wait_active();
    steps(200);
    drain("down");
  endtask

  initial begin
    done = 1'b0;
    now = 0;
    own_passed = 0;
    own_failed = 0;
    cov_rewinds = 0;
    cov_timeouts = 0;
    cov_nak_ignored = 0;
    cov_rewind_in_rewind = 0;
    cov_window_full = 0;
    cov_wraps = 0;
    cov_retrains = 0;
    cov_drops = 0;
    cov_enter_early = 0;
    cov_enter_late = 0;
    cov_ack_passed_replay = 0;
    cov_first_cycle_offer = 0;
    cov_stale_acks = 0;
    cov_ack_at_replay = 0;
    cov_timeout_emptied = 0;
    cov_holdoff_frozen = 0;
    cov_nak_inactive = 0;
    nak_round_trip = 0;
    measured_round_trip = 0;
    stale_valid = 1'b0;
    stale_ack = '0;
    flit_taken = 0;
    credit_taken = 0;
    tq_flit_valid = 1'b0;
    tq_flit_link = '0;
    tq_cr_valid = 1'b0;
    tq_cr_vc = '0;
    rx_ack_e = '1;
    corrupt_req = 1'b0;
    burst_max = 4;
    train_min = 16;
    train_max = 48;
    enter_early = 0;
    retrain_now = 0;
    down_now = 0;
    flit_rate = 0;
    credit_rate = 0;
    quiet_channel();
    default_registers();
    rst_n = 1'b0;
    lc_active = 1'b0;
    lc_enter_active = 1'b0;
    lc_down = 1'b0;
    path_on = 1'b0;

    reset_link();
    wait_active();
    phase_random();
    phase_holdoff();
    phase_lost_nak();
    phase_holdoff_training();
    phase_rewind_in_rewind();
    phase_window_full();
    phase_retrain_rewinds();
    phase_training();
    phase_zero_registers();
    phase_reset();
    phase_down();

    check(cov_wraps >= 4, "sequence numbers wrapped fewer than four times");
    check(cov_window_full > 0, "the window never filled");
    check(cov_nak_ignored > 0, "no NAK fell in a holdoff");
    check(cov_rewind_in_rewind > 0, "no rewind started during a rewind");
    check(cov_timeouts > 0, "no replay timeout");
    check(cov_retrains > 0, "no retrain request");
    check(cov_drops > 0, "no flit dropped in DOWN");
    check(cov_enter_early > 0 && cov_enter_late > 0, "a rewind on entry to ACTIVE was missed");
    check(cov_ack_passed_replay > 0, "no acknowledgment passed a running replay");
    check(cov_ack_at_replay > 0, "no acknowledgment of the next frame to replay");
    check(cov_stale_acks > 0, "no acknowledgment outside the window");
    check(cov_timeout_emptied > 0, "no timeout in the cycle that emptied the window");
    check(cov_holdoff_frozen > 0, "no NAK in a holdoff that spans a training");
    check(cov_nak_inactive > 0, "no NAK before the entry into ACTIVE");
    check(cov_first_cycle_offer > 0, "no offer in the first cycle after reset");
    check(u_far.delivered_flits > 1000, "fewer than 1000 flits delivered");

    $display("%s: %0d flits and %0d credits delivered, %0d bad, %0d ahead and %0d duplicate frames",
             NAME, u_far.delivered_flits, u_far.delivered_credits, u_far.bad_frames,
             u_far.ahead_frames, u_far.duplicate_frames);
    $display("%s: NAK round trip %0d cycles", NAME, measured_round_trip);
    $display("%s: %0d rewinds, %0d timeouts, %0d NAKs in holdoff, %0d rewinds in rewinds", NAME,
             cov_rewinds, cov_timeouts, cov_nak_ignored, cov_rewind_in_rewind);
    $display("%s: %0d full-window cycles, %0d wraps, %0d retrain requests, %0d drops", NAME,
             cov_window_full, cov_wraps, cov_retrains, cov_drops);
    done = 1'b1;
  end

endmodule
