module bn_d2d_chk (
    clk,
    rst_n,
    rs_rst_n,
    rs_run,
    fi_valid,
    fi_vc,
    fi_epoch,
    co_credit,
    fo_valid,
    tx_lane,
    pready,
    st_link_up,
    st_epoch_held,
    lc_state,
    lc_rx_en,
    lc_down,
    rx_co_credit,
    tq_drop_credit,
    tq_flit_valid,
    tq_flit_epoch,
    tx_flit_take,
    tq_acc_cnt
);

  parameter int FLIT_W = 128;
  parameter int SEQ_W = 6;
  parameter int LANES = 184;
  parameter int LANE_GROUPS = 4;
  parameter int GROUP_SPARES = 2;
  parameter int TXQ_DEPTH = 64;
  parameter int TQ_CNT_W = $clog2(TXQ_DEPTH) + 1;

  /* verilator lint_off UNUSEDPARAM */
  `include "bn_d2d_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input logic clk;
  input logic rst_n;
  input logic rs_rst_n;
  input logic rs_run;
  input logic fi_valid;
  input logic [D2D_VC_W-1:0] fi_vc;
  input logic fi_epoch;
  input logic [D2D_NUM_VC-1:0] co_credit;
  input logic fo_valid;
  input logic [LANES-1:0] tx_lane;
  input logic pready;
  input logic st_link_up;
  input logic [NUM_EPOCHS-1:0] st_epoch_held;
  input logic [LS_W-1:0] lc_state;
  input logic lc_rx_en;
  input logic lc_down;
  input logic [D2D_NUM_VC-1:0] rx_co_credit;
  input logic [D2D_NUM_VC-1:0] tq_drop_credit;
  input logic tq_flit_valid;
  input logic tq_flit_epoch;
  input logic tx_flit_take;
  input logic [D2D_NUM_VC*TQ_CNT_W-1:0] tq_acc_cnt;

  logic reset_seen;

  bn_d2d_chk_start u_start (
      .clk    (clk),
      .rst_n  (rs_rst_n),
      .started(reset_seen)
  );

  // Outputs in reset and in the two synchronizer cycles after it. The port reset marks the
  // cycles, because a random start can leave the synchronizer at any value. The reset takes two
  // edges to pass the synchronizer, the router-side outputs are cleared after the second and the
  // lanes at the third.
  logic quiet;
  logic ports_quiet;

  assign ports_quiet = !fo_valid && co_credit == '0 && !pready;
  assign quiet = tx_lane == '0 && ports_quiet;

  a_reset_ports_quiet :
  assert property (@(posedge clk) !rst_n [* 3] |-> ports_quiet)
  else
    $error(
        "bn_d2d_chk: active in reset: flit out %b, credit out %b, APB ready %b",
        $sampled(
            fo_valid
        ),
        $sampled(
            co_credit
        ),
        $sampled(
            pready
        )
    );

  a_reset_lanes_quiet :
  assert property (@(posedge clk) !rst_n [* 4] |-> tx_lane == '0)
  else $error("bn_d2d_chk: lanes driven in reset");

  a_release_quiet :
  assert property (@(posedge clk) !rst_n [* 3] ##1 rst_n |-> quiet ##1 quiet)
  else $error("bn_d2d_chk: lanes, flit out, credit out or APB ready active in the reset release");

  // link states
  logic [LS_W-1:0] state_q;
  logic active_q;
  logic link_up_q;
  logic rx_en_q;

  always_ff @(posedge clk or negedge rs_rst_n) begin
    if (!rs_rst_n) begin
      state_q   <= LS_RESET;
      active_q  <= 1'b0;
      link_up_q <= 1'b0;
      rx_en_q   <= 1'b0;
    end else begin
      state_q   <= lc_state;
      active_q  <= lc_state == LS_ACTIVE;
      link_up_q <= st_link_up;
      rx_en_q   <= lc_rx_en;
    end
  end

  function automatic logic legal_step(input logic [LS_W-1:0] from, input logic [LS_W-1:0] to);
    if (from == to) return 1'b1;
    case (from)
      LS_RESET:  return to == LS_TRAIN;
      LS_TRAIN:  return to == LS_ACTIVE || to == LS_FAILED || to == LS_DOWN;
      LS_ACTIVE: return to == LS_TRAIN || to == LS_DOWN;
      LS_FAILED: return to == LS_TRAIN;
      default:   return 1'b0;
    endcase
  endfunction

  a_state_known :
  assert property (@(posedge clk) disable iff (!rs_rst_n || !reset_seen)
      lc_state inside {LS_RESET, LS_TRAIN, LS_ACTIVE, LS_FAILED, LS_DOWN})
  else $error("bn_d2d_chk: link state %0d is not a state", $sampled(lc_state));

  a_state_step :
  assert property (@(posedge clk) disable iff (!rs_rst_n || !reset_seen) legal_step(
      state_q, lc_state
  ))
  else $error("bn_d2d_chk: link state went from %0d to %0d", $sampled(state_q), $sampled(lc_state));

  // delivery
  a_deliver_up :
  assert property (@(posedge clk) disable iff (!rs_rst_n || !reset_seen)
      fo_valid |-> active_q && rx_en_q && (st_link_up || link_up_q))
  else $error("bn_d2d_chk: flit out from a frame received while the link was not up");

  a_down_quiet :
  assert property (@(posedge clk) disable iff (!rs_rst_n || !reset_seen)
      lc_state == LS_DOWN |-> !fo_valid && rx_co_credit == '0)
  else $error("bn_d2d_chk: flit or credit delivered in DOWN");

  a_credit_sources :
  assert property (@(posedge clk) disable iff (!rs_rst_n || !reset_seen) (rx_co_credit & tq_drop_credit) == '0)
  else $error("bn_d2d_chk: received and dropped credits on one VC in one cycle");

  // credits returned per VC against flits accepted, counted at the ports
  int owed[D2D_NUM_VC];

  always_ff @(posedge clk or negedge rs_rst_n) begin
    if (!rs_rst_n) begin
      for (int vc = 0; vc < D2D_NUM_VC; vc++) owed[vc] <= 0;
    end else begin
      for (int vc = 0; vc < D2D_NUM_VC; vc++) begin
        owed[vc] <= owed[vc] + int'(rs_run && fi_valid && int'(fi_vc) == vc) - int'(co_credit[vc]);
      end
    end
  end

  for (genvar vc = 0; vc < D2D_NUM_VC; vc++) begin : g_vc
    a_credit_owed :
    assert property (@(posedge clk) disable iff (!rs_rst_n || !reset_seen) co_credit[vc] |-> owed[vc] > 0)
    else $error("bn_d2d_chk: credit returned on VC %0d with no flit of it accepted", vc);

    // acc is the count of the local router's credits that it does not hold
    a_acc_owed :
    assert property (@(posedge clk) disable iff (!rs_rst_n || !reset_seen)
        int'(tq_acc_cnt[vc*TQ_CNT_W+:TQ_CNT_W]) == owed[vc])
    else
      $error(
          "bn_d2d_chk: VC %0d acc %0d, expected %0d",
          vc,
          $sampled(
              tq_acc_cnt[vc*TQ_CNT_W+:TQ_CNT_W]
          ),
          $sampled(
              owed[vc]
          )
      );
  end

  // flits of each epoch in the TX queue, counted at flit in and at the sender's take
  int queued[NUM_EPOCHS];
  logic [NUM_EPOCHS-1:0] taken_q;
  logic accept;
  logic take;

  assign accept = rs_run && fi_valid && !lc_down;
  assign take   = tx_flit_take && tq_flit_valid;

  always_ff @(posedge clk or negedge rs_rst_n) begin
    if (!rs_rst_n) begin
      for (int epoch = 0; epoch < NUM_EPOCHS; epoch++) queued[epoch] <= 0;
      taken_q <= '0;
    end else begin
      for (int epoch = 0; epoch < NUM_EPOCHS; epoch++) begin
        if (lc_down) begin
          queued[epoch] <= 0;
        end else begin
          queued[epoch] <= queued[epoch] + int'(accept && int'(fi_epoch) == epoch) -
              int'(take && int'(tq_flit_epoch) == epoch);
        end
        taken_q[epoch] <= take && int'(tq_flit_epoch) == epoch;
      end
    end
  end

  for (genvar epoch = 0; epoch < NUM_EPOCHS; epoch++) begin : g_epoch
    a_take_accepted :
    assert property (@(posedge clk) disable iff (!rs_rst_n || !reset_seen)
        take && int'(tq_flit_epoch) == epoch |->
        queued[epoch] + int'(accept && int'(fi_epoch) == epoch) > 0)
    else $error("bn_d2d_chk: sender took a flit of epoch %0d that flit in never gave", epoch);

    a_epoch_queued :
    assert property (@(posedge clk) disable iff (!rs_rst_n || !reset_seen)
        queued[epoch] > 0 || taken_q[epoch] |-> st_epoch_held[epoch])
    else $error("bn_d2d_chk: epoch %0d not held while the link holds a flit of it", epoch);
  end

endmodule

bind bn_d2d bn_d2d_chk #(
    .FLIT_W(FLIT_W),
    .SEQ_W(SEQ_W),
    .LANES(LANES),
    .LANE_GROUPS(LANE_GROUPS),
    .GROUP_SPARES(GROUP_SPARES),
    .TXQ_DEPTH(TXQ_DEPTH)
) u_bn_d2d_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rs_rst_n(rs_rst_n),
    .rs_run(rs_run),
    .fi_valid(fi_valid),
    .fi_vc(fi_vc),
    .fi_epoch(fi_epoch),
    .co_credit(co_credit),
    .fo_valid(fo_valid),
    .tx_lane(tx_lane),
    .pready(pready),
    .st_link_up(st_link_up),
    .st_epoch_held(st_epoch_held),
    .lc_state(lc_state),
    .lc_rx_en(lc_rx_en),
    .lc_down(lc_down),
    .rx_co_credit(rx_co_credit),
    .tq_drop_credit(tq_drop_credit),
    .tq_flit_valid(tq_flit_valid),
    .tq_flit_epoch(tq_flit_link[LK_EPOCH]),
    .tx_flit_take(tx_flit_take),
    .tq_acc_cnt(tq_acc_cnt)
);
