module tb_d2d_txq_bench #(
    parameter int FLIT_W = 128,
    parameter int TXQ_DEPTH = 64,
    parameter string NAME = "64x128",
    parameter int CYCLES = 4000
) (
    input  logic clk,
    output int   passed,
    output int   failed,
    output logic done
);

  localparam int NUM_VC = 8;
  localparam int VC_W = 3;
  localparam int LINK_W = FLIT_W + 13;
  localparam int EPOCH_BIT = 5;
  localparam int CNT_W = $clog2(TXQ_DEPTH) + 1;
  localparam int ROUTER_DEPTH = 4;
  localparam int ROUTER_RSP_DEPTH = 6;
  localparam int ROUTER_CREDITS = 36;
  localparam int REPORT_MAX = 20;
  localparam int FILL_LIMIT = 4000;

  logic rst_n;
  logic run;
  logic fi_valid;
  logic [LINK_W-1:0] fi_link;
  logic [NUM_VC-1:0] ci_credit;
  logic lc_down;
  logic tx_flit_take;
  logic tx_cr_take;
  logic fo_valid;
  logic [VC_W-1:0] fo_vc;
  logic [NUM_VC-1:0] rx_co_credit;

  wire tq_flit_valid;
  wire [LINK_W-1:0] tq_flit_link;
  wire tq_cr_valid;
  wire [VC_W-1:0] tq_cr_vc;
  wire [NUM_VC-1:0] tq_drop_credit;
  wire [CNT_W-1:0] tq_count;
  wire [1:0] tq_epoch_held;
  wire [NUM_VC*CNT_W-1:0] tq_acc_cnt;
  wire [NUM_VC*CNT_W-1:0] tq_dlv_cnt;
  wire [CNT_W-1:0] tq_ev_drop;

  bn_d2d_txq #(
      .FLIT_W   (FLIT_W),
      .TXQ_DEPTH(TXQ_DEPTH)
  ) u_txq (
      .clk           (clk),
      .rst_n         (rst_n),
      .run           (run),
      .fi_valid      (fi_valid),
      .fi_link       (fi_link),
      .ci_credit     (ci_credit),
      .lc_down       (lc_down),
      .tx_flit_take  (tx_flit_take),
      .tx_cr_take    (tx_cr_take),
      .fo_valid      (fo_valid),
      .fo_vc         (fo_vc),
      .rx_co_credit  (rx_co_credit),
      .tq_flit_valid (tq_flit_valid),
      .tq_flit_link  (tq_flit_link),
      .tq_cr_valid   (tq_cr_valid),
      .tq_cr_vc      (tq_cr_vc),
      .tq_drop_credit(tq_drop_credit),
      .tq_count      (tq_count),
      .tq_epoch_held (tq_epoch_held),
      .tq_acc_cnt    (tq_acc_cnt),
      .tq_dlv_cnt    (tq_dlv_cnt),
      .tq_ev_drop    (tq_ev_drop)
  );

  // reference: the queue, the per-VC counts, the pending credits and the round-robin pointer
  logic [LINK_W-1:0] queue[$];
  int acc[NUM_VC];
  int dlv[NUM_VC];
  int pend[NUM_VC];
  int rr_next;
  bit drop_expected[NUM_VC];

  // router models on both sides: far buffer credits in use and the local input buffer
  int budget[NUM_VC];
  int in_flight[NUM_VC];
  int router_buffer[NUM_VC];
  bit down_mode;

  // load profile, in percent
  int p_flit;
  int p_take;
  int p_cr_take;
  int p_ci;
  int p_fo;
  int p_return;

  // events seen
  int cov_bypass;
  int cov_bypass_held;
  int cov_full;
  int cov_stream;
  int cov_down_drop;
  int cov_down_arrive;
  int cov_cr_bypass;
  int cov_both_epochs;
  int reports;
  longint now;

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  task automatic check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (reports < REPORT_MAX) $error("%s cycle %0d: %s", NAME, now, what);
      reports++;
    end
  endtask

  function automatic int vc_of(logic [LINK_W-1:0] link);
    return int'(link[VC_W-1:0]);
  endfunction

  // filled a word at a time into whole words, so that no write passes the end of the link
  function automatic logic [LINK_W-1:0] random_link(int vc);
    logic [(LINK_W+31)/32*32-1:0] words;
    for (int word = 0; word < (LINK_W + 31) / 32; word++) words[word*32+:32] = $urandom;
    words[VC_W-1:0] = vc[VC_W-1:0];
    return words[LINK_W-1:0];
  endfunction

  function automatic int router_depth(int vc);
    return (vc % 4 == 3) ? ROUTER_RSP_DEPTH : ROUTER_DEPTH;
  endfunction

  // router sizes: six VCs of 4 and two of 6 when the queue holds them all, else an even share
  task automatic set_budget(bit limit);
    for (int vc = 0; vc < NUM_VC; vc++) begin
      if (!limit && TXQ_DEPTH >= ROUTER_CREDITS) budget[vc] = router_depth(vc);
      else budget[vc] = TXQ_DEPTH / NUM_VC;
    end
  endtask

  task automatic set_profile(int flit, int take, int cr_take, int ci, int fo, int ret);
    p_flit = flit;
    p_take = take;
    p_cr_take = cr_take;
    p_ci = ci;
    p_fo = fo;
    p_return = ret;
  endtask

  task automatic model_reset();
    queue.delete();
    for (int vc = 0; vc < NUM_VC; vc++) begin
      acc[vc] = 0;
      dlv[vc] = 0;
      pend[vc] = 0;
      drop_expected[vc] = 0;
      in_flight[vc] = 0;
      router_buffer[vc] = 0;
    end
    rr_next = 0;
  endtask

  task automatic idle_inputs();
    fi_valid = 1'b0;
    fi_link = '0;
    ci_credit = '0;
    tx_flit_take = 1'b0;
    tx_cr_take = 1'b0;
    fo_valid = 1'b0;
    fo_vc = '0;
    rx_co_credit = '0;
  endtask

  // legal stimulus: flits only with a far credit, credits only for flits delivered, deliveries
  // only with a credit of the local router's buffer, far returns only for flits sent
  task automatic drive_inputs(bit allow_flit);
    int options[$];
    idle_inputs();
    if (allow_flit && chance(p_flit)) begin
      for (int vc = 0; vc < NUM_VC; vc++) if (acc[vc] < budget[vc]) options.push_back(vc);
      if (options.size() != 0) begin
        fi_valid = 1'b1;
        fi_link  = random_link(options[$urandom_range(options.size()-1)]);
      end
    end
    for (int vc = 0; vc < NUM_VC; vc++) begin
      if (router_buffer[vc] > 0 && chance(p_ci)) ci_credit[vc] = 1'b1;
      if (!lc_down && in_flight[vc] > 0 && chance(p_return)) rx_co_credit[vc] = 1'b1;
    end
    if (!lc_down && chance(p_fo)) begin
      int vc = $urandom_range(NUM_VC - 1);
      if (dlv[vc] < router_depth(vc)) begin
        fo_valid = 1'b1;
        fo_vc = vc[VC_W-1:0];
      end
    end
  endtask

  function automatic int rr_pick(bit [NUM_VC-1:0] request);
    for (int step = 0; step < NUM_VC; step++) begin
      int vc = (rr_next + step) % NUM_VC;
      if (request[vc]) return vc;
    end
    return -1;
  endfunction

  // expected outputs of this cycle, from the reference state and the inputs
  bit exp_flit_valid;
  logic [LINK_W-1:0] exp_link;
  bit [NUM_VC-1:0] cr_request;
  int exp_cr_vc;

  task automatic check_offers(string when);
    bit [1:0] held;
    exp_flit_valid = run && !lc_down && (queue.size() != 0 || fi_valid);
    exp_link = queue.size() != 0 ? queue[0] : fi_link;
    for (int vc = 0; vc < NUM_VC; vc++)
      cr_request[vc] = run && !lc_down && (pend[vc] > 0 || ci_credit[vc]);
    exp_cr_vc = rr_pick(cr_request);

    check(tq_flit_valid === exp_flit_valid, $sformatf(
          "%s: flit offer %b, expected %b with %0d queued",
          when,
          tq_flit_valid,
          exp_flit_valid,
          queue.size()
          ));
    if (exp_flit_valid)
      check(tq_flit_link === exp_link, $sformatf(
            "%s: offered flit %h, expected %h", when, tq_flit_link, exp_link));
    check(tq_cr_valid === (exp_cr_vc >= 0), $sformatf(
          "%s: credit offer %b, requests %b", when, tq_cr_valid, cr_request));
    if (exp_cr_vc >= 0)
      check(int'(tq_cr_vc) == exp_cr_vc, $sformatf(
            "%s: credit VC %0d, expected %0d of requests %b", when, tq_cr_vc, exp_cr_vc, cr_request
            ));

    held = '0;
    foreach (queue[i]) held[queue[i][EPOCH_BIT]] = 1'b1;
    check(tq_epoch_held === held, $sformatf("epoch flags %b, expected %b", tq_epoch_held, held));
    if (held == 2'b11) cov_both_epochs++;
    check(int'(tq_count) == queue.size(), $sformatf(
          "count %0d, expected %0d", tq_count, queue.size()));
    check(int'(tq_ev_drop) == (lc_down ? queue.size() + int'(run && fi_valid) : 0), $sformatf(
          "dropped %0d with %0d queued", tq_ev_drop, queue.size()));
    for (int vc = 0; vc < NUM_VC; vc++) begin
      check(
          int'(tq_acc_cnt[vc*CNT_W+:CNT_W]) == acc[vc] &&
                int'(tq_dlv_cnt[vc*CNT_W+:CNT_W]) == dlv[vc],
          $sformatf(
          "VC %0d counts acc %0d dlv %0d, expected %0d %0d",
          vc,
          tq_acc_cnt[vc*CNT_W+:CNT_W],
          tq_dlv_cnt[vc*CNT_W+:CNT_W],
          acc[vc],
          dlv[vc]
          ));
      check(tq_drop_credit[vc] === drop_expected[vc], $sformatf(
            "VC %0d dropped credit %b, expected %b", vc, tq_drop_credit[vc], drop_expected[vc]));
    end
  endtask

  // one cycle from a falling edge: inputs, offers, takes drawn from the offers, offers again,
  // reference step
  task automatic cycle_now(bit allow_flit, bit allow_take, bit force_flit);
    bit flit_taken;
    bit cr_taken;
    bit [NUM_VC-1:0] returned;
    lc_down = down_mode;
    drive_inputs(allow_flit);
    if (force_flit) begin
      fi_valid = 1'b1;
      fi_link  = random_link($urandom_range(NUM_VC - 1));
    end
    #1;
    check_offers("before the takes");

    flit_taken = allow_take && exp_flit_valid && chance(p_take);
    cr_taken = exp_cr_vc >= 0 && chance(p_cr_take);
    tx_flit_take = flit_taken;
    tx_cr_take = cr_taken;
    #1;
    check_offers("after the takes");

    if (flit_taken && queue.size() == 0) cov_bypass++;
    if (!flit_taken && exp_flit_valid && queue.size() == 0) cov_bypass_held++;
    if (flit_taken && queue.size() > 2) cov_stream++;
    if (cr_taken && pend[exp_cr_vc] == 0) cov_cr_bypass++;
    if (queue.size() == TXQ_DEPTH) cov_full++;
    if (lc_down && run && fi_valid) cov_down_arrive++;
    for (int vc = 0; vc < NUM_VC; vc++) if (drop_expected[vc]) cov_down_drop++;

    // flits
    if (lc_down) begin
      queue.delete();
    end else begin
      bit bypass = queue.size() == 0;
      logic [LINK_W-1:0] sent = fi_link;
      if (flit_taken && !bypass) sent = queue.pop_front();
      if (flit_taken) in_flight[vc_of(sent)]++;
      if (run && fi_valid && !(flit_taken && bypass)) queue.push_back(fi_link);
    end

    // counts, pending credits and the credit returns that DOWN makes
    returned = rx_co_credit;
    for (int vc = 0; vc < NUM_VC; vc++) begin
      bit cr_sent = cr_taken && exp_cr_vc == vc;
      if (drop_expected[vc]) returned[vc] = 1'b1;
      acc[vc] += int'(run && fi_valid && vc_of(fi_link) == vc) - int'(returned[vc]);
      if (rx_co_credit[vc]) in_flight[vc]--;
      dlv[vc]  = lc_down ? 0 : dlv[vc] + int'(fo_valid && int'(fo_vc) == vc) - int'(cr_sent);
      pend[vc] = lc_down ? 0 : pend[vc] + int'(ci_credit[vc]) - int'(cr_sent);
      router_buffer[vc] += int'(fo_valid && int'(fo_vc) == vc) - int'(ci_credit[vc]);
      drop_expected[vc] = lc_down && acc[vc] > 0;
    end
    if (cr_taken) rr_next = (exp_cr_vc + 1) % NUM_VC;
    now++;
  endtask

  task automatic cycle(bit allow_flit, bit allow_take);
    @(negedge clk);
    cycle_now(allow_flit, allow_take, 1'b0);
  endtask

  // reset with random inputs, which must be ignored, and a flit in the first cycle after it
  task automatic apply_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    run = 1'b0;
    down_mode = 1'b0;
    lc_down = 1'b0;
    model_reset();
    for (int count = 0; count < cycles; count++) begin
      idle_inputs();
      fi_valid  = $urandom_range(1);
      fi_link   = random_link($urandom_range(NUM_VC - 1));
      ci_credit = NUM_VC'($urandom);
      #1;
      check(!tq_flit_valid && !tq_cr_valid && tq_drop_credit == '0 && tq_count == '0,
            "offer or credit return in reset");
      @(negedge clk);
    end
    rst_n = 1'b1;
    run   = 1'b1;
    cycle_now(1'b1, 1'b1, 1'b1);
  endtask

  task automatic traffic(int cycles);
    for (int count = 0; count < cycles; count++) cycle(1, 1);
  endtask

  // no takes until the queue holds TXQ_DEPTH flits, then one take every cycle
  task automatic fill_and_drain();
    int waited = 0;
    set_budget(1);
    set_profile(70, 0, 50, 20, 20, 90);
    while (queue.size() < TXQ_DEPTH && waited < FILL_LIMIT) begin
      cycle(1, 0);
      waited++;
    end
    check(queue.size() == TXQ_DEPTH, $sformatf(
          "the queue reached only %0d of %0d", queue.size(), TXQ_DEPTH));
    set_profile(0, 100, 50, 20, 20, 50);
    for (int count = 0; count < TXQ_DEPTH + 4; count++) cycle(0, 1);
    check(queue.size() == 0, "the queue did not drain at one flit per cycle");
    set_budget(0);
  endtask

  // DOWN under traffic: everything held is dropped and every accepted flit is credited back
  task automatic down_episode(int cycles);
    down_mode = 1'b1;
    set_profile(30, 0, 0, 30, 0, 0);
    traffic(cycles);
    set_profile(0, 0, 0, 30, 0, 0);
    traffic(TXQ_DEPTH + 4);
    for (int vc = 0; vc < NUM_VC; vc++)
      check(int'(tq_acc_cnt[vc*CNT_W+:CNT_W]) == 0, $sformatf(
            "VC %0d still holds %0d flits after DOWN", vc, tq_acc_cnt[vc*CNT_W+:CNT_W]));
  endtask

  initial begin
    rst_n = 1'b0;
    run = 1'b0;
    lc_down = 1'b0;
    passed = 0;
    failed = 0;
    done = 1'b0;
    down_mode = 1'b0;
    reports = 0;
    now = 0;
    cov_bypass = 0;
    cov_bypass_held = 0;
    cov_full = 0;
    cov_stream = 0;
    cov_down_drop = 0;
    cov_down_arrive = 0;
    cov_cr_bypass = 0;
    cov_both_epochs = 0;
    idle_inputs();
    set_budget(0);
    set_profile(30, 90, 80, 30, 30, 30);
    apply_reset(3);

    // light load: mostly passed straight through
    traffic(CYCLES / 8);

    // heavy load with slow takes, so flits pile up in the RAM
    set_profile(80, 40, 40, 50, 60, 40);
    traffic(CYCLES / 4);

    fill_and_drain();

    // bursts of takes and credits
    for (int burst = 0; burst < 8; burst++) begin
      set_profile($urandom_range(20, 95), $urandom_range(0, 100), $urandom_range(0, 100),
                  $urandom_range(10, 90), $urandom_range(10, 90), $urandom_range(10, 90));
      traffic(CYCLES / 32);
    end

    // DOWN with a loaded queue, then the reset that ends it
    set_profile(80, 20, 40, 50, 60, 10);
    traffic(CYCLES / 16);
    down_episode(CYCLES / 16);
    apply_reset(2);

    // a reset in mid-traffic
    set_profile(60, 50, 50, 40, 40, 40);
    traffic(CYCLES / 8);
    apply_reset(1);
    traffic(CYCLES / 8);
    fill_and_drain();

    // DOWN straight after the first cycle of traffic
    set_profile(50, 30, 30, 30, 30, 30);
    traffic(2);
    down_episode(CYCLES / 32);
    apply_reset(2);
    traffic(CYCLES / 16);

    check(cov_bypass > 0, "no flit passed straight through");
    check(cov_bypass_held > 0, "no arriving flit was left in an empty queue");
    check(cov_full > 0, "the queue never filled");
    check(cov_stream > TXQ_DEPTH, "no stream of takes from the RAM");
    check(cov_down_drop > 0 && cov_down_arrive > 0, "no credit returned for a flit in DOWN");
    check(cov_cr_bypass > 0, "no credit passed straight through");
    check(cov_both_epochs > 0, "never flits of both epochs held");
    $display("%s: bypass %0d, held on arrival %0d, full cycles %0d, streamed %0d, DOWN returns %0d",
             NAME, cov_bypass, cov_bypass_held, cov_full, cov_stream, cov_down_drop);
    done = 1'b1;
  end

endmodule
