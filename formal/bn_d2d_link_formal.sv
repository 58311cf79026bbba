module bn_d2d_link_formal (
    clk,
    flit_offer,
    credit_offer,
    ctl_enter,
    ctl_stay,
    ctl_go,
    ctl_down,
    corrupt,
    error_frame,
    replay_timeout,
    nak_holdoff,
    quiet_start,
    pick
);

  parameter FLIT_W = 8;
  parameter SEQ_W = 3;
  parameter LANES = 56;
  parameter LANE_GROUPS = 2;
  parameter GROUP_SPARES = 2;
  parameter REPLAY_DEPTH = 4;

  // timer registers at these values, or free in every cycle
  parameter FIXED_TIMERS = 0;
  parameter REPLAY_TIMEOUT = 12;
  parameter NAK_HOLDOFF = 8;

  // property groups: order of delivery, and delivery within BOUND cycles once errors stop
  parameter CHECK_ORDER = 1;
  parameter CHECK_BOUND = 0;
  parameter BOUND = 21;
  parameter COVER = 0;

  `include "bn_d2d_defs.vh"

  localparam ENDS = 2;
  localparam WIN_W = $clog2(REPLAY_DEPTH) + 1;
  localparam IDX_W = SEQ_W + 1;
  localparam KINDS = 1 << SEQ_W;
  localparam AGE_W = $clog2(BOUND + 1) + 1;

  input clk;
  input [ENDS-1:0] flit_offer;
  input [ENDS-1:0] credit_offer;
  input [ENDS-1:0] ctl_enter;
  input [ENDS-1:0] ctl_stay;
  input [ENDS-1:0] ctl_go;
  input [ENDS-1:0] ctl_down;
  input [ENDS-1:0] corrupt;
  input [ENDS*FRAME_W-1:0] error_frame;
  input [ENDS*RTO_W-1:0] replay_timeout;
  input [ENDS*HOLDOFF_W-1:0] nak_holdoff;
  input quiet_start;
  input pick;

  // link fields of the flit in the frame with index idx
  function automatic [LINK_W-1:0] link_of;
    input [IDX_W-1:0] idx;
    integer bit_idx;
    begin
      for (bit_idx = 0; bit_idx < LINK_W; bit_idx = bit_idx + 1) begin
        link_of[bit_idx] = idx[bit_idx%IDX_W] ^ (bit_idx % 3 == 1);
      end
    end
  endfunction

  // body of a sequenced frame, from its kind and index
  function automatic [BODY_W-1:0] body_of;
    input has_flit;
    input has_credit;
    input [IDX_W-1:0] idx;
    begin
      body_of = {BODY_W{1'b0}};
      body_of[BD_CR_VALID] = has_credit;
      if (has_credit) body_of[BD_CR_VC_HI:BD_CR_VC_LO] = idx[D2D_VC_W-1:0];
      body_of[BD_FV] = has_flit;
      if (has_flit) body_of[BD_LINK_LO+:LINK_W] = link_of(idx);
    end
  endfunction

  // reset in the first cycle only
  reg first_cycle = 1'b1;

  always @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  wire rst_n = !first_cycle;
  wire run = rst_n;

  // errors stop for good once both ends are past their guard
  reg quiet_q;
  wire [ENDS-1:0] lc_active;
  wire quiet = quiet_q || (CHECK_BOUND && rst_n && quiet_start && &lc_active);

  always @(posedge clk) begin
    if (!rst_n) begin
      quiet_q <= 1'b0;
    end else if (quiet) begin
      quiet_q <= 1'b1;
    end
  end

  always @(*) begin
    if (quiet) assume (corrupt == {ENDS{1'b0}} && ctl_stay == {ENDS{1'b1}});
  end

  // per end: link controller, sender, receiver, and the channel that carries its frames
  wire [ENDS-1:0] lc_enter;
  wire [ENDS-1:0] lc_down;
  wire [ENDS-1:0] new_frame;
  wire [ENDS*IDX_W-1:0] sent_idx;
  wire [ENDS*FRAME_W-1:0] raw_frame;
  wire [ENDS-1:0] raw_bad;
  wire [ENDS-1:0] delivered;
  wire [ENDS*IDX_W-1:0] dlv_idx;

  genvar e;
  generate
    for (e = 0; e < ENDS; e = e + 1) begin : g_end
      localparam FAR = 1 - e;

      // link controller, free within its contract
      reg  lc_rx_en_q;
      reg  lc_active_q;
      reg  lc_enter_q;
      reg  lc_down_q;

      wire lc_state_active = !lc_down_q && (lc_rx_en_q ? ctl_stay[e] : ctl_enter[e]);
      wire lc_state_down = lc_down_q || (!lc_rx_en_q && !ctl_enter[e] && ctl_down[e]);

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

      assign lc_active[e] = lc_active_q;
      assign lc_enter[e]  = lc_enter_q;
      assign lc_down[e]   = lc_down_q;

      // The source numbers sequenced frames. A flit carries the index of its frame and a credit
      // its low bits as the VC, so the far end can check order and count.
      reg [IDX_W-1:0] sent_q;
      wire [LINK_W-1:0] offer_link = link_of(sent_q);
      wire [D2D_VC_W-1:0] offer_vc = sent_q[D2D_VC_W-1:0];

      wire send_on = run && !lc_down_q;

      wire [RTO_W-1:0] rto = FIXED_TIMERS ? RTO_W'(REPLAY_TIMEOUT) : replay_timeout[e*RTO_W+:RTO_W];
      wire [HOLDOFF_W-1:0] holdoff = FIXED_TIMERS ? HOLDOFF_W'(NAK_HOLDOFF) :
          nak_holdoff[e*HOLDOFF_W+:HOLDOFF_W];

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
          .tq_flit_valid     (send_on && flit_offer[e]),
          .tq_flit_link      (offer_link),
          .tq_cr_valid       (send_on && credit_offer[e]),
          .tq_cr_vc          (offer_vc),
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

      assign new_frame[e] = tx_flit_take || tx_cr_take;

      // body kinds of the frames in flight, by index
      reg [KINDS-1:0] has_flit_q;
      reg [KINDS-1:0] has_credit_q;

      always @(posedge clk) begin
        if (!rst_n) begin
          sent_q <= {IDX_W{1'b0}};
        end else if (new_frame[e]) begin
          sent_q <= sent_q + 1'b1;
          has_flit_q[sent_q[SEQ_W-1:0]] <= tx_flit_take;
          has_credit_q[sent_q[SEQ_W-1:0]] <= tx_cr_take;
        end
      end

      assign sent_idx[e*IDX_W+:IDX_W] = sent_q;

      // TX lane register here and RX lane register at the far end, with empty lane maps. A frame
      // that the channel corrupts may take any value. Outside the ACTIVE state the lanes carry
      // training words, which count as corrupted frames.
      reg [FRAME_W-1:0] lane_q;
      reg framed_q = 1'b0;
      reg [FRAME_W-1:0] raw_q;
      reg raw_bad_q = 1'b1;

      wire lane_bad = corrupt[e] || !framed_q;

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

      // frames delivered here from the far end, counted by index
      reg [IDX_W-1:0] dlv_q;
      wire credit_out = rx_co_credit != {D2D_NUM_VC{1'b0}};

      assign delivered[e] = fo_valid || credit_out;

      always @(posedge clk) begin
        if (!rst_n) begin
          dlv_q <= {IDX_W{1'b0}};
        end else if (delivered[e]) begin
          dlv_q <= dlv_q + 1'b1;
        end
      end

      assign dlv_idx[e*IDX_W+:IDX_W] = dlv_q;
    end
  endgenerate

  // A frame from end 0 that the bound follows, taken at any time. Its age counts the quiet
  // cycles since it was taken.
  reg mark_live;
  reg mark_used;
  reg [IDX_W-1:0] mark_idx;
  reg [AGE_W-1:0] mark_age;
  wire mark_take = CHECK_BOUND && pick && new_frame[0] && !mark_used;
  wire mark_done = delivered[1] && dlv_idx[IDX_W+:IDX_W] == mark_idx;

  always @(posedge clk) begin
    if (!rst_n) begin
      mark_live <= 1'b0;
      mark_used <= 1'b0;
      mark_age  <= {AGE_W{1'b0}};
    end else if (mark_take) begin
      mark_live <= 1'b1;
      mark_used <= 1'b1;
      mark_idx  <= sent_idx[IDX_W-1:0];
      mark_age  <= AGE_W'(quiet);
    end else if (mark_live) begin
      mark_live <= !mark_done;
      if (quiet && mark_age != {AGE_W{1'b1}}) mark_age <= mark_age + 1'b1;
    end
  end

  // replayed frames of end 0, in step with their delivery at end 1
  reg [2:0] replay_pipe;

  always @(posedge clk) begin
    replay_pipe <= {replay_pipe[1:0], rst_n && g_end[0].u_tx.tx_replay_f1_q};
  end

  generate
    for (e = 0; e < ENDS; e = e + 1) begin : g_check
      localparam FAR = 1 - e;

      wire [IDX_W-1:0] far_sent = sent_idx[FAR*IDX_W+:IDX_W];
      wire [IDX_W-1:0] here_dlv = dlv_idx[e*IDX_W+:IDX_W];
      wire [SEQ_W-1:0] here_kind = here_dlv[SEQ_W-1:0];
      wire [IDX_W-1:0] in_flight = far_sent - here_dlv;
      wire [D2D_VC_W-1:0] exp_vc = here_dlv[D2D_VC_W-1:0];
      wire [LINK_W-1:0] exp_link = link_of(here_dlv);

      wire [SEQ_W-1:0] far_ack = g_end[FAR].u_tx.tx_ack_ptr_q;
      wire [SEQ_W-1:0] far_send = g_end[FAR].u_tx.tx_send_ptr_q;
      wire [SEQ_W-1:0] here_expect = g_end[e].u_rx.rx_expect_q;

      // The job script cuts the receiver's syndrome, which then fails exactly for the frames that
      // the channel marked bad. Whether the CRC finds every corruption is a separate question.
      wire crc_ok = g_end[e].u_rx.rx_syn_c3 == {CRC_W{1'b0}};

      always @(*) begin
        assume (crc_ok == !raw_bad[FAR]);
      end

      if (CHECK_ORDER) begin : g_order
        // every frame delivered once, in order, with the body it was sent with
        fv_flit_order :
        assert property (@(posedge clk) !rst_n || !g_end[e].fo_valid ||
          (g_end[FAR].has_flit_q[here_kind] && g_end[e].fo_link == exp_link));

        fv_credit_order :
        assert property (@(posedge clk) !rst_n || !delivered[e] ||
          (g_end[e].rx_co_credit == (g_end[FAR].has_credit_q[here_kind] ?
           D2D_NUM_VC'(1) << exp_vc : {D2D_NUM_VC{1'b0}})));

        fv_frame_whole :
        assert property (@(posedge clk) !rst_n || !delivered[e] ||
          g_end[e].fo_valid == g_end[FAR].has_flit_q[here_kind]);

        // nothing delivered that was not sent, and at most a window of frames between
        fv_sent_first :
        assert property (@(posedge clk) !rst_n ||
          (in_flight <= REPLAY_DEPTH && (!delivered[e] || in_flight != {IDX_W{1'b0}})));

        // the far sender frees no frame that was not delivered here
        fv_ack_delivered :
        assert property (@(posedge clk) !rst_n || lc_down[FAR] ||
          SEQ_W'(here_expect - far_ack) <= SEQ_W'(far_send - far_ack));
      end
    end

    // Strengthening for induction, from sender e to receiver FAR. Frames in the pipeline are
    // rebuilt within a few cycles, so only the state that lives longer is stated here: the
    // pointers, the replay buffer, the receiver's E and the counts of the wrapper.
    for (e = 0; e < ENDS; e = e + 1) begin : g_inv
      localparam FAR = 1 - e;

      wire [SEQ_W-1:0] ack_ptr = g_end[e].u_tx.tx_ack_ptr_q;
      wire [SEQ_W-1:0] send_ptr = g_end[e].u_tx.tx_send_ptr_q;
      wire [SEQ_W-1:0] replay_ptr = g_end[e].u_tx.tx_replay_ptr_q;
      wire [WIN_W-1:0] window = g_end[e].tx_window;
      wire [IDX_W-1:0] sent = sent_idx[e*IDX_W+:IDX_W];
      wire [KINDS-1:0] has_flit = g_end[e].has_flit_q;
      wire [KINDS-1:0] has_credit = g_end[e].has_credit_q;
      wire [SEQ_W-1:0] far_expect = g_end[FAR].u_rx.rx_expect_q;
      wire [IDX_W-1:0] far_dlv = dlv_idx[FAR*IDX_W+:IDX_W];

      // A sequenced frame at any stage carries the body sent with its sequence number, and it
      // was built among the last few frames.
      wire [FRAME_W-1:0] f1_frame = g_end[e].tx_frame_f1;
      wire [FRAME_W-1:0] lane_frame = g_end[e].lane_q;
      wire [FRAME_W-1:0] raw_frame_here = g_end[e].raw_q;

      wire [SEQ_W-1:0] f1_seq = f1_frame[FR_SEQ_HI:FR_SEQ_LO];
      wire [SEQ_W-1:0] lane_seq = lane_frame[FR_SEQ_HI:FR_SEQ_LO];
      wire [SEQ_W-1:0] raw_seq = raw_frame_here[FR_SEQ_HI:FR_SEQ_LO];
      wire [BODY_W-1:0] f1_body = f1_frame[FR_BODY_LO+:BODY_W];
      wire [BODY_W-1:0] lane_body = lane_frame[FR_BODY_LO+:BODY_W];
      wire [BODY_W-1:0] raw_body = raw_frame_here[FR_BODY_LO+:BODY_W];
      wire [SEQ_W-1:0] f1_dist = send_ptr - f1_seq;
      wire [SEQ_W-1:0] lane_dist = send_ptr - lane_seq;
      wire [SEQ_W-1:0] raw_dist = send_ptr - raw_seq;
      wire [BODY_W-1:0] f1_expect = body_of(
          has_flit[f1_seq], has_credit[f1_seq], sent - IDX_W'(f1_dist)
      );
      wire [BODY_W-1:0] lane_expect = body_of(
          has_flit[lane_seq], has_credit[lane_seq], sent - IDX_W'(lane_dist)
      );
      wire [BODY_W-1:0] raw_expect = body_of(
          has_flit[raw_seq], has_credit[raw_seq], sent - IDX_W'(raw_dist)
      );

      wire f1_ok = !(f1_body[BD_FV] || f1_body[BD_CR_VALID]) ||
          (f1_dist != 0 && f1_dist <= 5 && f1_body == f1_expect);
      wire lane_ok = !g_end[e].framed_q || !(lane_body[BD_FV] || lane_body[BD_CR_VALID]) ||
          (lane_dist != 0 && lane_dist <= 6 && lane_body == lane_expect);
      wire raw_ok = raw_bad[e] || !(raw_body[BD_FV] || raw_body[BD_CR_VALID]) ||
          (raw_dist != 0 && raw_body == raw_expect);

      // live entries of the replay buffer
      wire [REPLAY_DEPTH-1:0] slot_ok;
      genvar slot;
      for (slot = 0; slot < REPLAY_DEPTH; slot = slot + 1) begin : g_slot
        localparam [SEQ_W-2:0] SLOT = slot;
        wire [SEQ_W-2:0] offset = SLOT - ack_ptr[SEQ_W-2:0];
        wire [SEQ_W-1:0] slot_seq = ack_ptr + SEQ_W'(offset);
        wire [SEQ_W-1:0] slot_dist = send_ptr - slot_seq;
        wire [BODY_W-1:0] stored = g_end[e].u_tx.u_replay_ram.g_flops.ram_mem_q[slot];
        wire [BODY_W-1:0] slot_expect = body_of(
            has_flit[slot_seq], has_credit[slot_seq], sent - IDX_W'(slot_dist)
        );
        assign slot_ok[slot] = WIN_W'(offset) >= window || stored == slot_expect;
      end

      if (CHECK_ORDER) begin : g_strengthen
        fv_inv_pointers :
        assert property (@(posedge clk) !rst_n ||
          (sent[SEQ_W-1:0] == send_ptr && window == WIN_W'(SEQ_W'(send_ptr - ack_ptr)) &&
           window <= REPLAY_DEPTH && (!g_end[e].tx_rewinding ||
           WIN_W'(SEQ_W'(replay_ptr - ack_ptr)) <= window)));

        fv_inv_expect :
        assert property (@(posedge clk) !rst_n ||
          (g_end[FAR].u_rx.rx_last_q == far_expect - 1'b1 &&
           far_dlv[SEQ_W-1:0] + delivered[FAR] == far_expect));

        fv_inv_frames :
        assert property (@(posedge clk) !rst_n || (f1_ok && lane_ok && raw_ok));

        fv_inv_replay :
        assert property (@(posedge clk) !rst_n || &slot_ok);
      end
    end

    if (CHECK_BOUND) begin : g_bound
      fv_delivery_bound :
      assert property (@(posedge clk) !rst_n || !mark_live || mark_done || mark_age < BOUND);
    end

    if (COVER) begin : g_cover
      c_window_full :
      cover property (@(posedge clk) rst_n && g_end[0].tx_window == REPLAY_DEPTH);

      c_wrap :
      cover property (@(posedge clk) rst_n && delivered[1] && dlv_idx[IDX_W+:IDX_W] == KINDS);

      c_rewind_in_rewind :
      cover property (@(posedge clk) rst_n && g_end[0].u_tx.tx_rewind_start &&
        g_end[0].tx_rewinding && lc_active[0]);

      c_timer_rewind :
      cover property (@(posedge clk) rst_n && g_end[0].u_tx.tx_rewind_start &&
        g_end[0].u_tx.tx_timeout);

      c_nak_rewind :
      cover property (@(posedge clk) rst_n && g_end[0].u_tx.tx_rewind_start &&
        g_end[0].u_tx.tx_nak_trigger);

      c_nak_in_holdoff :
      cover property (@(posedge clk) rst_n && g_end[0].rx_nak && lc_active[0] &&
        g_end[0].u_tx.tx_holdoff_q != {HOLDOFF_W{1'b0}} && g_end[0].tx_window != 0);

      c_replay_delivered :
      cover property (@(posedge clk) rst_n && delivered[1] && replay_pipe[2]);

      c_enter_rewind :
      cover property (@(posedge clk) rst_n && lc_enter[0] && g_end[0].u_tx.tx_rewind_start);
    end
  endgenerate

endmodule
