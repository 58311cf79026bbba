module bn_d2d_rx_chk (
    clk,
    rst_n,
    run,
    ln_rx_frame,
    ln_rx_sel,
    lc_rx_en,
    lc_down,
    rg_repair_threshold,
    rg_repair_window,
    fo_valid,
    fo_link,
    rx_co_credit,
    rx_ack_valid,
    rx_ack_seq,
    rx_nak,
    rx_ack_e,
    rx_nak_req,
    rx_bad,
    rx_good,
    rx_err_state,
    rx_repair_cnt,
    rx_at_thr
);

  parameter int FLIT_W = 128;
  parameter int SEQ_W = 6;
  parameter int LANES = 184;
  parameter int LANE_GROUPS = 4;
  parameter int GROUP_SPARES = 2;

  /* verilator lint_off UNUSEDPARAM */
  `include "bn_d2d_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int SEQ_HALF = 1 << (SEQ_W - 1);
  localparam int COUNT_MAX = (1 << REPAIR_CNT_W) - 1;

  input logic clk;
  input logic rst_n;
  input logic run;
  input logic [FRAME_W-1:0] ln_rx_frame;
  input logic [FRAME_W*SEL_W-1:0] ln_rx_sel;
  input logic lc_rx_en;
  input logic lc_down;
  input logic [REPAIR_CNT_W-1:0] rg_repair_threshold;
  input logic [WINDOW_W-1:0] rg_repair_window;
  input logic fo_valid;
  input logic [LINK_W-1:0] fo_link;
  input logic [D2D_NUM_VC-1:0] rx_co_credit;
  input logic rx_ack_valid;
  input logic [SEQ_W-1:0] rx_ack_seq;
  input logic rx_nak;
  input logic [SEQ_W-1:0] rx_ack_e;
  input logic rx_nak_req;
  input logic rx_bad;
  input logic rx_good;
  input logic rx_err_state;
  input logic [LANES*REPAIR_CNT_W-1:0] rx_repair_cnt;
  input logic [LANES-1:0] rx_at_thr;

  logic reset_seen;

  bn_d2d_chk_start u_start (
      .clk    (clk),
      .rst_n  (rst_n),
      .started(reset_seen)
  );

  // received CRC field XOR the CRC of the received bits, highest bit shifted in first
  function automatic logic [CRC_W-1:0] frame_syndrome(input logic [FRAME_W-1:0] frame);
    logic [CRC_W-1:0] crc;
    logic feedback;
    crc = CRC_SEED;
    for (int position = FRAME_W - 1; position >= CRC_W; position--) begin
      feedback = crc[CRC_W-1] ^ frame[position];
      crc = {crc[CRC_W-2:0], 1'b0} ^ (feedback ? CRC_POLY : '0);
    end
    return frame[CRC_W-1:0] ^ crc ^ CRC_XOR;
  endfunction

  // syndrome of each single flipped bit, by linearity against the all-zero frame
  function automatic logic [FRAME_W*CRC_W-1:0] single_syndromes();
    logic [FRAME_W*CRC_W-1:0] entries;
    logic [FRAME_W-1:0] flipped;
    for (int position = 0; position < FRAME_W; position++) begin
      flipped = '0;
      flipped[position] = 1'b1;
      entries[position*CRC_W+:CRC_W] = frame_syndrome(flipped) ^ frame_syndrome('0);
    end
    return entries;
  endfunction

  localparam logic [FRAME_W*CRC_W-1:0] SINGLE = single_syndromes();

  // the frame as the receiver table sees it
  logic take;
  logic [CRC_W-1:0] syndrome;
  logic good;
  logic bad;
  logic sequenced;
  logic [SEQ_W-1:0] frame_seq;
  logic [SEQ_W-1:0] distance;
  logic in_order;
  logic ahead;
  logic deliver;
  logic nak_request;
  logic window_end;
  int error_lane;
  logic [SEQ_W-1:0] expect_q;
  logic [WINDOW_W-1:0] window_q;

  always_comb begin
    take = run && lc_rx_en && !lc_down;
    syndrome = frame_syndrome(ln_rx_frame);
    good = take && syndrome == '0;
    bad = take && syndrome != '0;
    sequenced = ln_rx_frame[FR_BODY_LO+BD_FV] || ln_rx_frame[FR_BODY_LO+BD_CR_VALID];
    frame_seq = ln_rx_frame[FR_SEQ_HI:FR_SEQ_LO];
    distance = frame_seq - expect_q;
    in_order = distance == '0;
    ahead = !in_order && int'(distance) < SEQ_HALF;
    deliver = good && sequenced && in_order;
    nak_request = bad || (good && sequenced && ahead);
    window_end = rg_repair_window != '0 && 32'(window_q) + 1 >= 32'(rg_repair_window);
  end

  // physical lane of the logical lane whose single flip gives this syndrome
  always_comb begin
    error_lane = -1;
    if (bad) begin
      for (int position = 0; position < FRAME_W; position++) begin
        if (SINGLE[position*CRC_W+:CRC_W] == syndrome) begin
          error_lane = (position / GROUP_LOGICAL) * GROUP_LANES + position % GROUP_LOGICAL +
              int'(ln_rx_sel[position*SEL_W+:SEL_W]);
        end
      end
    end
  end

  // expected outputs one cycle after the frame
  logic took_q;
  logic bad_q;
  logic good_q;
  logic fo_valid_q;
  logic [LINK_W-1:0] link_q;
  logic [D2D_NUM_VC-1:0] credit_q;
  logic [SEQ_W-1:0] ack_q;
  logic nak_q;
  logic nak_request_q;
  logic error_q;
  logic [FRAME_W*SEL_W-1:0] sel_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      took_q <= 1'b0;
      bad_q <= 1'b0;
      good_q <= 1'b0;
      fo_valid_q <= 1'b0;
      credit_q <= '0;
      nak_q <= 1'b0;
      nak_request_q <= 1'b0;
      error_q <= 1'b0;
      expect_q <= '0;
      window_q <= '0;
    end else begin
      took_q <= take;
      bad_q <= bad;
      good_q <= good;
      fo_valid_q <= deliver && ln_rx_frame[FR_BODY_LO+BD_FV];
      credit_q <= '0;
      if (deliver && ln_rx_frame[FR_BODY_LO+BD_CR_VALID]) begin
        credit_q[ln_rx_frame[FR_BODY_LO+BD_CR_VC_LO+:D2D_VC_W]] <= 1'b1;
      end
      nak_q <= good && ln_rx_frame[FR_NAK];
      nak_request_q <= nak_request;
      if (nak_request) error_q <= 1'b1;
      else if (deliver) error_q <= 1'b0;
      if (deliver) expect_q <= expect_q + 1'b1;
      if (take) window_q <= window_end ? '0 : window_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    link_q <= ln_rx_frame[FR_BODY_LO+BD_LINK_LO+:LINK_W];
    ack_q  <= ln_rx_frame[FR_ACK_HI:FR_ACK_LO];
    sel_q  <= ln_rx_sel;
  end

  // delivery
  a_deliver_good :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) fo_valid |-> fo_valid_q)
  else $error("bn_d2d_rx_chk: flit delivered from a frame that is bad, idle or out of order");

  a_deliver_due :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) fo_valid_q |-> fo_valid && fo_link == link_q)
  else $error("bn_d2d_rx_chk: good in-order flit not delivered as received");

  a_credit :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) rx_co_credit == credit_q)
  else
    $error("bn_d2d_rx_chk: credit out %b, expected %b", $sampled(rx_co_credit), $sampled(credit_q));

  a_quiet_off :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !took_q |-> !fo_valid && rx_co_credit == '0 && !rx_ack_valid && !rx_nak_req && !rx_bad &&
      !rx_good)
  else $error("bn_d2d_rx_chk: frame acted on while the receiver was off, in DOWN or in reset");

  // sequence
  a_expect :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) rx_ack_e == expect_q - 1'b1)
  else
    $error(
        "bn_d2d_rx_chk: acknowledgment %0d, expected %0d",
        $sampled(
            rx_ack_e
        ),
        $sampled(
            expect_q - 1'b1
        )
    );

  logic [SEQ_W-1:0] ack_e_q;

  always_ff @(posedge clk) ack_e_q <= rx_ack_e;

  a_expect_step :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      took_q |-> rx_ack_e == ack_e_q + SEQ_W'(fo_valid || rx_co_credit != '0))
  else $error("bn_d2d_rx_chk: E moved by other than one delivery");

  // to the sender
  a_ack :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      rx_ack_valid == good_q && (!rx_ack_valid || rx_ack_seq == ack_q) && rx_nak == nak_q)
  else $error("bn_d2d_rx_chk: acknowledgment or NAK does not follow the good frame");

  a_nak_request :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) rx_nak_req == nak_request_q)
  else
    $error(
        "bn_d2d_rx_chk: NAK request %b, expected %b for a bad or ahead frame",
        $sampled(
            rx_nak_req
        ),
        $sampled(
            nak_request_q
        )
    );

  a_frame_class :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) rx_bad == bad_q && rx_good == good_q)
  else $error("bn_d2d_rx_chk: good and bad frame pulses do not follow the CRC");

  a_error_state :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) rx_err_state == error_q)
  else
    $error("bn_d2d_rx_chk: error state %b, expected %b", $sampled(rx_err_state), $sampled(error_q));

  // The decode reads the selects one cycle after the frame, so they must hold across it.
  a_sel_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) bad_q |-> ln_rx_sel == sel_q)
  else $error("bn_d2d_rx_chk: lane selects changed under the decode of a bad frame");

  // repair counters, with the decode and the window clear two cycles behind the frame
  int lane_pipe[2];
  logic [1:0] clear_pipe;
  int count_model[LANES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_pipe[0] <= -1;
      lane_pipe[1] <= -1;
      clear_pipe   <= '0;
      for (int lane = 0; lane < LANES; lane++) count_model[lane] <= 0;
    end else begin
      lane_pipe[0] <= error_lane;
      lane_pipe[1] <= lane_pipe[0];
      clear_pipe   <= {clear_pipe[0], take && window_end};
      for (int lane = 0; lane < LANES; lane++) begin
        if (clear_pipe[1]) count_model[lane] <= 0;
        else if (lane == lane_pipe[1] && count_model[lane] < COUNT_MAX)
          count_model[lane] <= count_model[lane] + 1;
      end
    end
  end

  logic [LANES*REPAIR_CNT_W-1:0] count_q;
  logic [LANES-1:0] raised;

  always_ff @(posedge clk) count_q <= rx_repair_cnt;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      raised[lane] = rx_repair_cnt[lane*REPAIR_CNT_W+:REPAIR_CNT_W] != '0 &&
          rx_repair_cnt[lane*REPAIR_CNT_W+:REPAIR_CNT_W] ==
          count_q[lane*REPAIR_CNT_W+:REPAIR_CNT_W] + 1'b1;
    end
  end

  a_one_increment :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $countones(raised) <= 1)
  else $error("bn_d2d_rx_chk: more than one repair counter counted in a cycle");

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic [REPAIR_CNT_W-1:0] count;
    assign count = rx_repair_cnt[lane*REPAIR_CNT_W+:REPAIR_CNT_W];

    a_count :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) int'(count) == count_model[lane])
    else
      $error(
          "bn_d2d_rx_chk: lane %0d repair count %0d, expected %0d",
          lane,
          $sampled(
              count
          ),
          $sampled(
              count_model[lane]
          )
      );

    a_saturate :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        int'(count_q[lane*REPAIR_CNT_W+:REPAIR_CNT_W]) == COUNT_MAX && count != '0 |->
        int'(count) == COUNT_MAX)
    else $error("bn_d2d_rx_chk: lane %0d repair count left its maximum", lane);

    a_at_threshold :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        rx_at_thr[lane] == (rg_repair_threshold != '0 && count >= rg_repair_threshold))
    else $error("bn_d2d_rx_chk: lane %0d threshold flag %b", lane, $sampled(rx_at_thr[lane]));
  end

endmodule

bind bn_d2d_rx bn_d2d_rx_chk #(
    .FLIT_W(FLIT_W),
    .SEQ_W(SEQ_W),
    .LANES(LANES),
    .LANE_GROUPS(LANE_GROUPS),
    .GROUP_SPARES(GROUP_SPARES)
) u_bn_d2d_rx_chk (
    .clk(clk),
    .rst_n(rst_n),
    .run(run),
    .ln_rx_frame(ln_rx_frame),
    .ln_rx_sel(ln_rx_sel),
    .lc_rx_en(lc_rx_en),
    .lc_down(lc_down),
    .rg_repair_threshold(rg_repair_threshold),
    .rg_repair_window(rg_repair_window),
    .fo_valid(fo_valid),
    .fo_link(fo_link),
    .rx_co_credit(rx_co_credit),
    .rx_ack_valid(rx_ack_valid),
    .rx_ack_seq(rx_ack_seq),
    .rx_nak(rx_nak),
    .rx_ack_e(rx_ack_e),
    .rx_nak_req(rx_nak_req),
    .rx_bad(rx_bad),
    .rx_good(rx_good),
    .rx_err_state(rx_err_state),
    .rx_repair_cnt(rx_repair_cnt),
    .rx_at_thr(rx_at_thr)
);
