module bn_d2d_pair_formal (
    clk,
    fi_valid,
    fi_vc,
    drain,
    ctl_enter,
    ctl_stay,
    ctl_go,
    ctl_down,
    corrupt,
    error_frame,
    replay_timeout,
    nak_holdoff,
    reset_one
);

  parameter FLIT_W = 8;
  parameter SEQ_W = 3;
  parameter LANES = 56;
  parameter LANE_GROUPS = 2;
  parameter GROUP_SPARES = 2;
  parameter REPLAY_DEPTH = 4;
  parameter TXQ_DEPTH = 8;

  // far input buffer: VC 0 and the RSP VC 7 are used, the other VCs have no slots
  parameter DEPTH_REQ = 3;
  parameter DEPTH_RSP = 5;

  // end 1 and its router may be reset alone after the first cycle
  parameter ONE_RESET = 0;

  // flits from both routers, or from router 0 alone with router 1 returning credits
  parameter BOTH_WAYS = 0;

  // property groups: credits across the pair, and the surviving end in DOWN
  parameter CHECK_CREDIT = 1;
  parameter CHECK_DOWN = 0;
  parameter COVER = 0;

  `include "bn_d2d_defs.vh"

  localparam ENDS = 2;
  localparam WIN_W = $clog2(REPLAY_DEPTH) + 1;
  localparam TQ_CNT_W = $clog2(TXQ_DEPTH) + 1;
  localparam CNT_W = TQ_CNT_W + 1;
  localparam RSP_VC = D2D_NUM_VC - 1;
  localparam MAX_DEPTH = DEPTH_REQ > DEPTH_RSP ? DEPTH_REQ : DEPTH_RSP;
  localparam WAIT_W = $clog2(MAX_DEPTH + 3) + 1;

  input clk;
  input [ENDS-1:0] fi_valid;
  input [ENDS*D2D_VC_W-1:0] fi_vc;
  input [ENDS*D2D_NUM_VC-1:0] drain;
  input [ENDS-1:0] ctl_enter;
  input [ENDS-1:0] ctl_stay;
  input [ENDS-1:0] ctl_go;
  input [ENDS-1:0] ctl_down;
  input [ENDS-1:0] corrupt;
  input [ENDS*FRAME_W-1:0] error_frame;
  input [ENDS*RTO_W-1:0] replay_timeout;
  input [ENDS*HOLDOFF_W-1:0] nak_holdoff;
  input reset_one;

  function automatic [CNT_W-1:0] depth_of;
    input integer vc;
    begin
      depth_of = vc == 0 ? CNT_W'(DEPTH_REQ) : vc == RSP_VC ? CNT_W'(DEPTH_RSP) : {CNT_W{1'b0}};
    end
  endfunction

  // reset of both ends in the first cycle, and of end 1 alone whenever reset_one is high
  reg first_cycle = 1'b1;

  always @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  wire [ENDS-1:0] end_rst_n;

  assign end_rst_n[0] = !first_cycle;
  assign end_rst_n[1] = !first_cycle && !(ONE_RESET && reset_one);

  // After end 1 is reset alone, end 0 enters DOWN at the end of step REQ, before any TACK, so
  // neither end returns to ACTIVE. End 0 may enter DOWN only then. End 1 may still reach ACTIVE
  // once end 0 is in DOWN, more than its controller allows, so that good frames reach end 0.
  reg reset_seen;

  always @(posedge clk) begin
    if (first_cycle) begin
      reset_seen <= 1'b0;
    end else if (!end_rst_n[1]) begin
      reset_seen <= 1'b1;
    end
  end

  wire after_reset = reset_seen || !end_rst_n[1];

  // flits dropped by end 0 when it entered DOWN
  reg  dropped;

  always @(posedge clk) begin
    if (first_cycle) begin
      dropped <= 1'b0;
    end else if (g_end[0].tq_ev_drop != 0 || g_end[0].tx_ev_drop != 0) begin
      dropped <= 1'b1;
    end
  end

  wire [ENDS-1:0] lc_down;
  wire [ENDS*FRAME_W-1:0] raw_frame;
  wire [ENDS-1:0] raw_bad;
  wire [ENDS-1:0] fo_valid;
  wire [ENDS*D2D_VC_W-1:0] fo_vc;
  wire [ENDS*D2D_NUM_VC-1:0] cr_take;
  wire [ENDS*D2D_NUM_VC-1:0] rx_credit;

  genvar e;
  genvar vc;
  generate
    for (e = 0; e < ENDS; e = e + 1) begin : g_end
      localparam FAR = 1 - e;

      wire rst_n = end_rst_n[e];
      wire run = rst_n;

      // link controller, free within its contract
      reg  lc_rx_en_q;
      reg  lc_active_q;
      reg  lc_enter_q;
      reg  lc_down_q;

      wire enter_ok = !after_reset || (e == 1 && lc_down[0]);
      wire down_ok = CHECK_DOWN && e == 0 && after_reset;
      wire lc_state_active = !lc_down_q && (lc_rx_en_q ? ctl_stay[e] : ctl_enter[e] && enter_ok);
      wire lc_state_down = lc_down_q || (down_ok && !lc_rx_en_q && !ctl_enter[e] && ctl_down[e]);

      always @(posedge clk) begin
        if (!rst_n) begin
          lc_rx_en_q  <= 1'b0;
          lc_active_q <= 1'b0;
          lc_enter_q  <= 1'b0;
          lc_down_q   <= 1'b0;
        end else begin
          lc_rx_en_q  <= lc_state_active;
          lc_down_q   <= lc_state_down;
          lc_enter_q  <= lc_rx_en_q && lc_state_active && !lc_active_q && !lc_enter_q && ctl_go[e];
          lc_active_q <= (lc_active_q || lc_enter_q) && lc_state_active;
        end
      end

      assign lc_down[e] = lc_down_q;

      // router: credits of the far input buffer, and its own input buffer
      wire [D2D_VC_W-1:0] send_vc = fi_vc[e*D2D_VC_W+:D2D_VC_W];
      wire [D2D_NUM_VC-1:0] frees = drain[e*D2D_NUM_VC+:D2D_NUM_VC] & {D2D_NUM_VC{rst_n}};
      wire [D2D_NUM_VC-1:0] co_credit;
      wire [D2D_NUM_VC*CNT_W-1:0] credit_count;
      wire [D2D_NUM_VC*CNT_W-1:0] buffered;
      wire [D2D_NUM_VC-1:0] send_ok;

      for (vc = 0; vc < D2D_NUM_VC; vc = vc + 1) begin : g_router
        reg [CNT_W-1:0] credit_q;
        reg [CNT_W-1:0] buffer_q;

        always @(posedge clk) begin
          if (!rst_n) begin
            credit_q <= depth_of(vc);
            buffer_q <= {CNT_W{1'b0}};
          end else begin
            credit_q <= credit_q - (fi_valid[e] && send_vc == vc) + co_credit[vc];
            buffer_q <= buffer_q + (fo_valid[e] && fo_vc[e*D2D_VC_W+:D2D_VC_W] == vc) - frees[vc];
          end
        end

        assign credit_count[vc*CNT_W+:CNT_W] = credit_q;
        assign buffered[vc*CNT_W+:CNT_W] = buffer_q;
        assign send_ok[vc] = send_vc == vc && credit_q != {CNT_W{1'b0}};

        // the router frees only slots that hold a flit
        always @(*) begin
          if (frees[vc]) assume (buffer_q != {CNT_W{1'b0}});
        end
      end

      // the router sends only with a credit and never into a reset adapter
      always @(*) begin
        if (fi_valid[e]) assume (rst_n && |send_ok && (BOTH_WAYS || e == 0));
      end

      wire [RTO_W-1:0] rto = replay_timeout[e*RTO_W+:RTO_W];
      wire [HOLDOFF_W-1:0] holdoff = nak_holdoff[e*HOLDOFF_W+:HOLDOFF_W];
      wire [LINK_W-1:0] fi_link = {{(LINK_W - D2D_VC_W) {1'b0}}, send_vc};

      wire tq_flit_valid;
      wire [LINK_W-1:0] tq_flit_link;
      wire tq_cr_valid;
      wire [D2D_VC_W-1:0] tq_cr_vc;
      wire [D2D_NUM_VC-1:0] tq_drop_credit;
      wire [TQ_CNT_W-1:0] tq_count;
      wire [NUM_EPOCHS-1:0] tq_epoch_held;
      wire [D2D_NUM_VC*TQ_CNT_W-1:0] tq_acc_cnt;
      wire [D2D_NUM_VC*TQ_CNT_W-1:0] tq_dlv_cnt;
      wire [TQ_CNT_W-1:0] tq_ev_drop;

      wire tx_flit_take;
      wire tx_cr_take;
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

      assign co_credit = rx_co_credit | tq_drop_credit;
      assign fo_vc[e*D2D_VC_W+:D2D_VC_W] = fo_link[LK_VC_HI:LK_VC_LO];
      assign rx_credit[e*D2D_NUM_VC+:D2D_NUM_VC] = rx_co_credit;

      bn_d2d_txq #(
          .FLIT_W   (FLIT_W),
          .TXQ_DEPTH(TXQ_DEPTH)
      ) u_txq (
          .clk           (clk),
          .rst_n         (rst_n),
          .run           (run),
          .fi_valid      (fi_valid[e]),
          .fi_link       (fi_link),
          .ci_credit     (frees),
          .lc_down       (lc_down_q),
          .tx_flit_take  (tx_flit_take),
          .tx_cr_take    (tx_cr_take),
          .fo_valid      (fo_valid[e]),
          .fo_vc         (fo_vc[e*D2D_VC_W+:D2D_VC_W]),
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

      assign cr_take[e*D2D_NUM_VC+:D2D_NUM_VC] =
          tx_cr_take ? D2D_NUM_VC'(1) << tq_cr_vc : {D2D_NUM_VC{1'b0}};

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
          .run               (run),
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
          .lc_active         (lc_active_q),
          .lc_enter_active   (lc_enter_q),
          .lc_down           (lc_down_q),
          .rg_replay_timeout (rto),
          .rg_nak_holdoff    (holdoff),
          .rg_retrain_rewinds({REWINDS_W{1'b0}}),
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

      // TX lane register of this end, reset with it, and RX lane register at the far end
      reg [FRAME_W-1:0] lane_q;
      reg framed_q = 1'b0;
      reg [FRAME_W-1:0] raw_q;
      reg raw_bad_q = 1'b1;

      wire lane_bad = corrupt[e] || !framed_q || !rst_n;

      always @(posedge clk) begin
        lane_q <= tx_frame_f1;
        framed_q <= rst_n && lc_rx_en_q;
        raw_q <= lane_bad ? error_frame[e*FRAME_W+:FRAME_W] : lane_q;
        raw_bad_q <= lane_bad;
      end

      assign raw_frame[e*FRAME_W+:FRAME_W] = raw_q;
      assign raw_bad[e] = raw_bad_q;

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
          .ln_rx_frame        (raw_frame[FAR*FRAME_W+:FRAME_W]),
          .ln_rx_sel          ({FRAME_W * SEL_W{1'b0}}),
          .lc_rx_en           (lc_rx_en_q),
          .lc_down            (lc_down_q),
          .rg_repair_threshold({REPAIR_CNT_W{1'b0}}),
          .rg_repair_window   ({WINDOW_W{1'b0}}),
          .fo_valid           (fo_valid[e]),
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

      // the receiver's CRC check, cut by the job script, fails exactly for frames marked bad
      always @(*) begin
        assume ((u_rx.rx_syn_c3 == {CRC_W{1'b0}}) == !raw_bad[FAR]);
      end
    end

    // Per VC and direction: flits accepted at one end and not yet delivered at the other, and
    // credits taken into frames at the other end and not yet pulsed at this one.
    for (e = 0; e < ENDS; e = e + 1) begin : g_flow
      localparam FAR = 1 - e;

      wire rst_n = end_rst_n[e] && end_rst_n[FAR];

      for (vc = 0; vc < D2D_NUM_VC; vc = vc + 1) begin : g_vc
        reg [CNT_W-1:0] transit_q;
        reg [CNT_W-1:0] owed_q;
        reg [WAIT_W-1:0] wait_q;

        wire accepted = fi_valid[e] && g_end[e].send_vc == vc;
        wire arrived = fo_valid[FAR] && fo_vc[FAR*D2D_VC_W+:D2D_VC_W] == vc;

        always @(posedge clk) begin
          if (!rst_n) begin
            transit_q <= {CNT_W{1'b0}};
            owed_q <= {CNT_W{1'b0}};
          end else begin
            transit_q <= transit_q + accepted - arrived;
            owed_q <= owed_q + cr_take[FAR*D2D_NUM_VC+vc] - rx_credit[e*D2D_NUM_VC+vc];
          end
        end

        // DOWN cycles since the entry or the last flit accepted on this VC
        always @(posedge clk) begin
          if (!end_rst_n[e] || !lc_down[e] || accepted) begin
            wait_q <= {WAIT_W{1'b0}};
          end else if (wait_q != {WAIT_W{1'b1}}) begin
            wait_q <= wait_q + 1'b1;
          end
        end

        wire [CNT_W-1:0] depth = depth_of(vc);
        wire [CNT_W-1:0] credits = g_end[e].credit_count[vc*CNT_W+:CNT_W];
        wire [CNT_W-1:0] acc = CNT_W'(g_end[e].tq_acc_cnt[vc*TQ_CNT_W+:TQ_CNT_W]);
        wire [CNT_W-1:0] far_buffer = g_end[FAR].buffered[vc*CNT_W+:CNT_W];
        wire [CNT_W-1:0] far_pend = CNT_W'(g_end[FAR].u_txq.tq_pend_cnt_q[vc*TQ_CNT_W+:TQ_CNT_W]);
        wire [CNT_W-1:0] far_dlv = CNT_W'(g_end[FAR].tq_dlv_cnt[vc*TQ_CNT_W+:TQ_CNT_W]);

        // the router's credits and acc, every cycle and in DOWN too
        fv_credit_local :
        assert property (@(posedge clk) !end_rst_n[e] || credits + acc == depth);

        // no flit reaches a full input buffer
        fv_no_overrun :
        assert property (@(posedge clk) !end_rst_n[FAR] || !arrived ||
          g_end[FAR].buffered[vc*CNT_W+:CNT_W] < depth);

        if (CHECK_CREDIT) begin : g_credit
          // every slot of the far buffer is a credit, a flit on its way or held, or a credit on
          // its way back
          fv_credit_pair :
          assert property (@(posedge clk) !rst_n ||
            (credits + transit_q + far_buffer + far_pend + owed_q == depth &&
             acc == transit_q + far_buffer + far_pend + owed_q));

          fv_credit_dlv :
          assert property (@(posedge clk) !rst_n || far_dlv == far_buffer + far_pend);
        end

        if (CHECK_DOWN && e == 0) begin : g_down
          // in DOWN every credit returns within two cycles plus one per flit held
          fv_down_return :
          assert property (@(posedge clk) !end_rst_n[e] || wait_q < depth + 2 || acc == 0);
        end
      end
    end

    for (e = 0; e < ENDS; e = e + 1) begin : g_check
      wire arrive = end_rst_n[e] && fi_valid[e] && !lc_down[e];

      // a flit sent with a credit is never lost at the queue
      fv_no_overflow :
      assert property (@(posedge clk) !end_rst_n[e] || !arrive ||
        g_end[e].u_txq.tq_store || g_end[e].u_txq.tq_bypass);

      if (CHECK_DOWN && e == 0) begin : g_down
        // the surviving end delivers no flit and no credit in DOWN
        fv_down_quiet :
        assert property (@(posedge clk) !end_rst_n[e] || !lc_down[e] ||
          (!fo_valid[e] && rx_credit[e*D2D_NUM_VC+:D2D_NUM_VC] == {D2D_NUM_VC{1'b0}}));
      end
    end

    if (COVER) begin : g_cover
      c_window_full :
      cover property (@(posedge clk) end_rst_n[0] && g_end[0].tx_window == REPLAY_DEPTH);

      c_credit_back :
      cover property (@(posedge clk) end_rst_n[0] && rx_credit[RSP_VC] &&
        g_end[0].g_router[RSP_VC].credit_q == 0);

      c_rewind :
      cover property (@(posedge clk) end_rst_n[0] && g_end[0].u_tx.tx_rewind_start &&
        g_end[0].tx_window == REPLAY_DEPTH);

      if (CHECK_DOWN) begin : g_down
        c_down_returned :
        cover property (@(posedge clk) end_rst_n[0] && lc_down[0] &&
          g_end[0].tq_drop_credit[RSP_VC] && g_flow[0].g_vc[RSP_VC].transit_q != 0);

        c_down_good_frame :
        cover property (@(posedge clk) end_rst_n[0] && lc_down[0] && !raw_bad[1]);

        c_far_restart :
        cover property (@(posedge clk) end_rst_n[0] && reset_seen && end_rst_n[1] &&
          g_end[0].buffered[RSP_VC*CNT_W+:CNT_W] != 0 &&
          g_end[1].g_router[RSP_VC].credit_q == DEPTH_RSP);

        c_down_full :
        cover property (@(posedge clk) end_rst_n[0] && lc_down[0] && dropped &&
          g_end[0].g_router[RSP_VC].credit_q == DEPTH_RSP &&
          g_end[0].g_router[0].credit_q == DEPTH_REQ);
      end
    end
  endgenerate

endmodule
