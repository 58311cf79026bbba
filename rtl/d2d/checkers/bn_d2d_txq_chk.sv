module bn_d2d_txq_chk #(
    parameter int FLIT_W = 128,
    parameter int SEQ_W = 6,
    parameter int LANES = 184,
    parameter int LANE_GROUPS = 4,
    parameter int GROUP_SPARES = 2,
    parameter int TXQ_DEPTH = 64,
    parameter int TQ_CNT_W = $clog2(TXQ_DEPTH) + 1,
    parameter int TQ_ADDR_W = (TXQ_DEPTH > 1) ? $clog2(TXQ_DEPTH) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic run,
    input logic fi_valid,
    input logic [FLIT_W+12:0] fi_link,
    input logic [7:0] ci_credit,
    input logic lc_down,
    input logic tx_flit_take,
    input logic tx_cr_take,
    input logic fo_valid,
    input logic [2:0] fo_vc,
    input logic [7:0] rx_co_credit,
    input logic tq_flit_valid,
    input logic [FLIT_W+12:0] tq_flit_link,
    input logic tq_cr_valid,
    input logic [2:0] tq_cr_vc,
    input logic [7:0] tq_cr_req,
    input logic [7:0] tq_drop_credit,
    input logic [TQ_CNT_W-1:0] tq_count,
    input logic [1:0] tq_epoch_held,
    input logic [8*TQ_CNT_W-1:0] tq_acc_cnt,
    input logic [8*TQ_CNT_W-1:0] tq_dlv_cnt,
    input logic [8*TQ_CNT_W-1:0] tq_pend_cnt,
    input logic [1:0] front,
    input logic landing,
    input logic [TQ_CNT_W-1:0] ram_count,
    input logic ram_we,
    input logic [TQ_ADDR_W-1:0] ram_waddr,
    input logic ram_re,
    input logic [TQ_ADDR_W-1:0] ram_raddr
);

  // the shared definitions are wider than this checker needs
  /* verilator lint_off UNUSEDPARAM */
  `include "bn_d2d_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // reference order of the stored flits, from the ports alone
  logic [LINK_W-1:0] shadow[$];

  logic reset_seen;

  bn_d2d_chk_start u_start (
      .clk    (clk),
      .rst_n  (rst_n),
      .started(reset_seen)
  );

  int   epoch_count[NUM_EPOCHS];
  logic arrive;
  logic bypass;
  logic store;
  logic pop;

  assign arrive = run && fi_valid;
  assign bypass = tx_flit_take && shadow.size() == 0;
  assign pop = tx_flit_take && shadow.size() != 0;
  assign store = arrive && !lc_down && !bypass;

  // the queue is changed in place, so the head and size are taken before the pop
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow.delete();
      for (int epoch = 0; epoch < NUM_EPOCHS; epoch++) epoch_count[epoch] <= 0;
    end else if (lc_down) begin
      shadow.delete();
      for (int epoch = 0; epoch < NUM_EPOCHS; epoch++) epoch_count[epoch] <= 0;
    end else begin
      logic [LINK_W-1:0] head;
      logic kept;
      head = shadow.size() != 0 ? shadow[0] : '0;
      kept = store && shadow.size() - int'(pop) < TXQ_DEPTH;
      if (pop) void'(shadow.pop_front());
      if (kept) shadow.push_back(fi_link);
      for (int epoch = 0; epoch < NUM_EPOCHS; epoch++) begin
        epoch_count[epoch] <= epoch_count[epoch] + int'(kept && int'(fi_link[LK_EPOCH]) == epoch) -
            int'(pop && int'(head[LK_EPOCH]) == epoch);
      end
    end
  end

  // queue
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) store |-> int'(tq_count) < TXQ_DEPTH || pop)
  else $error("bn_d2d_txq_chk: flit arrives at a full queue of %0d", TXQ_DEPTH);

  a_take_offered :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) tx_flit_take |-> tq_flit_valid)
  else $error("bn_d2d_txq_chk: flit taken while none is offered");

  a_offer :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    tq_flit_valid == (run && !lc_down && (shadow.size() != 0 || fi_valid)))
  else
    $error(
        "bn_d2d_txq_chk: flit offer %b with %0d queued",
        $sampled(
            tq_flit_valid
        ),
        $sampled(
            shadow.size()
        )
    );

  a_head :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    tq_flit_valid && shadow.size() != 0 |-> tq_flit_link == shadow[0])
  else $error("bn_d2d_txq_chk: head is not the oldest queued flit");

  a_bypass_only_empty :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    tq_flit_valid && shadow.size() == 0 |-> tq_flit_link == fi_link && tq_count == '0)
  else $error("bn_d2d_txq_chk: arriving flit offered while the queue holds flits");

  a_count :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    int'(tq_count) == shadow.size() && int'(tq_count) <= TXQ_DEPTH)
  else $error("bn_d2d_txq_chk: count %0d, %0d queued", $sampled(tq_count), $sampled(shadow.size()));

  a_count_parts :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    int'(tq_count) == int'(front) + int'(ram_count) && front <= 2'd2)
  else $error("bn_d2d_txq_chk: count is not front plus RAM");

  a_front_full_behind :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) ram_count != '0 || landing |-> front == 2'd2)
  else $error("bn_d2d_txq_chk: RAM holds flits while the front has room");

  a_ram_ports_apart :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) ram_we && ram_re |-> ram_waddr != ram_raddr)
  else $error("bn_d2d_txq_chk: RAM entry %0d read while it is written", $sampled(ram_raddr));

  a_no_ram_read_empty :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) ram_re |-> ram_count != '0)
  else $error("bn_d2d_txq_chk: RAM read while it is empty");

  genvar epoch;
  generate
    for (epoch = 0; epoch < NUM_EPOCHS; epoch++) begin : g_epoch
      a_epoch_held :
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        tq_epoch_held[epoch] == (epoch_count[epoch] != 0))
      else $error("bn_d2d_txq_chk: epoch %0d flag does not match the queued flits", epoch);
    end
  endgenerate

  // credit offer
  a_cr_take_offered :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) tx_cr_take |-> tq_cr_valid)
  else $error("bn_d2d_txq_chk: credit taken while none is offered");

  a_cr_requested :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) tq_cr_valid |-> tq_cr_req[tq_cr_vc])
  else $error("bn_d2d_txq_chk: credit offered on VC %0d without a request", $sampled(tq_cr_vc));

  a_no_offer_off :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
    !run || lc_down |-> !tq_flit_valid && !tq_cr_valid)
  else $error("bn_d2d_txq_chk: offer in reset or in DOWN");

  // per-VC counts and the return of credits in DOWN
  logic down_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) down_q <= 1'b0;
    else down_q <= lc_down;
  end

  a_empty_in_down :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) down_q |-> tq_count == '0)
  else $error("bn_d2d_txq_chk: queue not empty after the first DOWN cycle");

  a_one_credit_source :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) (rx_co_credit & tq_drop_credit) == '0)
  else $error("bn_d2d_txq_chk: delivered and dropped credits meet on one VC");

  genvar vc;
  generate
    for (vc = 0; vc < D2D_NUM_VC; vc++) begin : g_vc
      logic [TQ_CNT_W-1:0] acc;
      logic [TQ_CNT_W-1:0] pend;
      logic [TQ_CNT_W-1:0] dlv;
      assign dlv  = tq_dlv_cnt[vc*TQ_CNT_W+:TQ_CNT_W];
      assign acc  = tq_acc_cnt[vc*TQ_CNT_W+:TQ_CNT_W];
      assign pend = tq_pend_cnt[vc*TQ_CNT_W+:TQ_CNT_W];

      a_acc_bound :
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) int'(acc) <= TXQ_DEPTH)
      else $error("bn_d2d_txq_chk: VC %0d holds %0d accepted flits", vc, $sampled(acc));

      a_acc_not_negative :
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        rx_co_credit[vc] || tq_drop_credit[vc] |-> acc != '0 ||
            (arrive && fi_link[LK_VC_HI:LK_VC_LO] == vc))
      else $error("bn_d2d_txq_chk: credit returned on VC %0d with no flit accepted", vc);

      a_drop_until_zero :
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        down_q |-> tq_drop_credit[vc] == (acc != '0))
      else
        $error("bn_d2d_txq_chk: VC %0d credit return in DOWN with %0d accepted", vc, $sampled(acc));

      a_drop_only_down :
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !down_q |-> !tq_drop_credit[vc])
      else $error("bn_d2d_txq_chk: VC %0d credit dropped outside DOWN", vc);

      a_pend_dropped :
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) down_q |-> pend == '0 && dlv == '0)
      else $error("bn_d2d_txq_chk: VC %0d keeps pending or delivered credits in DOWN", vc);

      a_pend_taken :
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        tx_cr_take && tq_cr_vc == vc |-> pend != '0 || (run && ci_credit[vc]))
      else $error("bn_d2d_txq_chk: VC %0d credit taken with none pending", vc);

      // flits delivered less credits taken, and never fewer than the credits pending
      int   delivered;
      logic dlv_in;
      logic dlv_out;

      assign dlv_in  = fo_valid && fo_vc == vc;
      assign dlv_out = tx_cr_take && tq_cr_vc == vc;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) delivered <= 0;
        else if (lc_down) delivered <= 0;
        else delivered <= delivered + int'(dlv_in) - int'(dlv_out);
      end

      a_dlv_count :
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !down_q |-> int'(dlv) == delivered)
      else
        $error(
            "bn_d2d_txq_chk: VC %0d delivered count %0d, expected %0d",
            vc,
            $sampled(
                dlv
            ),
            $sampled(
                delivered
            )
        );

      a_pend_within_dlv :
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !down_q |-> pend <= dlv)
      else $error("bn_d2d_txq_chk: VC %0d has more credits pending than flits delivered", vc);

      c_drop :
      cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) tq_drop_credit[vc]);
    end
  endgenerate

  c_bypass :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) bypass && arrive);
  c_full :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) int'(tq_count) == TXQ_DEPTH);
  c_ram_stream :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) ram_re && pop ##1 ram_re && pop);

endmodule

bind bn_d2d_txq bn_d2d_txq_chk #(
    .FLIT_W   (FLIT_W),
    .TXQ_DEPTH(TXQ_DEPTH)
) u_txq_chk (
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
    .tq_cr_req     (tq_cr_req),
    .tq_drop_credit(tq_drop_credit),
    .tq_count      (tq_count),
    .tq_epoch_held (tq_epoch_held),
    .tq_acc_cnt    (tq_acc_cnt),
    .tq_dlv_cnt    (tq_dlv_cnt),
    .tq_pend_cnt   (tq_pend_cnt_q),
    .front         (tq_front_q),
    .landing       (tq_landing_q),
    .ram_count     (tq_ram_cnt_q),
    .ram_we        (tq_ram_we),
    .ram_waddr     (tq_wr_ptr_q),
    .ram_re        (tq_ram_re),
    .ram_raddr     (tq_rd_ptr_q)
);
