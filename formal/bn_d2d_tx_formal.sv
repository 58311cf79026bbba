module bn_d2d_tx_formal (
    clk,
    flit_offer,
    flit_link,
    credit_offer,
    credit_vc,
    ack_valid,
    ack_seq,
    nak,
    ack_e,
    nak_req,
    ctl_enter,
    ctl_stay,
    ctl_go,
    ctl_down,
    replay_timeout,
    nak_holdoff,
    retrain_rewinds,
    flip_enable,
    flip_at,
    burst,
    burst_at,
    use_burst,
    frame_kind
);

  parameter FLIT_W = 8;
  parameter SEQ_W = 3;
  parameter LANES = 56;
  parameter LANE_GROUPS = 2;
  parameter GROUP_SPARES = 2;
  parameter REPLAY_DEPTH = 4;

  // property groups: window and replay buffer, and the frame CRC against the receiver's check,
  // with up to three bits flipped (CHECK_CRC 1) or a burst of up to 16 (CHECK_CRC 2)
  parameter CHECK_WINDOW = 1;
  parameter CHECK_CRC = 0;
  parameter COVER = 0;

  `include "bn_d2d_defs.vh"

  localparam WIN_W = $clog2(REPLAY_DEPTH) + 1;
  localparam FLIPS = 3;
  localparam POS_W = $clog2(FRAME_W);

  input clk;
  input flit_offer;
  input [LINK_W-1:0] flit_link;
  input credit_offer;
  input [D2D_VC_W-1:0] credit_vc;
  input ack_valid;
  input [SEQ_W-1:0] ack_seq;
  input nak;
  input [SEQ_W-1:0] ack_e;
  input nak_req;
  input ctl_enter;
  input ctl_stay;
  input ctl_go;
  input ctl_down;
  input [RTO_W-1:0] replay_timeout;
  input [HOLDOFF_W-1:0] nak_holdoff;
  input [REWINDS_W-1:0] retrain_rewinds;
  input [FLIPS-1:0] flip_enable;
  input [FLIPS*POS_W-1:0] flip_at;
  input [CRC_W-1:0] burst;
  input [POS_W-1:0] burst_at;
  input use_burst;
  input [1:0] frame_kind;

  // reset in the first cycle only
  reg first_cycle = 1'b1;

  always @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  wire rst_n = !first_cycle;
  wire run = rst_n;

  // link controller, free within its contract
  reg  lc_rx_en_q;
  reg  lc_active_q;
  reg  lc_enter_q;
  reg  lc_down_q;

  wire lc_state_active = !lc_down_q && (lc_rx_en_q ? ctl_stay : ctl_enter);
  wire lc_state_down = lc_down_q || (!lc_rx_en_q && !ctl_enter && ctl_down);

  always @(posedge clk) begin
    if (!rst_n) begin
      lc_rx_en_q  <= 1'b0;
      lc_active_q <= 1'b0;
      lc_enter_q  <= 1'b0;
      lc_down_q   <= 1'b0;
    end else begin
      lc_rx_en_q  <= lc_state_active;
      lc_down_q   <= lc_state_down;
      lc_enter_q  <= lc_rx_en_q && lc_state_active && !lc_active_q && !lc_enter_q && ctl_go;
      lc_active_q <= (lc_active_q || lc_enter_q) && lc_state_active;
    end
  end

  // the receiver reports a NAK only with the acknowledgment of a good frame
  always @(*) begin
    if (nak) assume (ack_valid);
  end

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
      .tq_flit_valid     (run && !lc_down_q && flit_offer),
      .tq_flit_link      (flit_link),
      .tq_cr_valid       (run && !lc_down_q && credit_offer),
      .tq_cr_vc          (credit_vc),
      .tx_flit_take      (tx_flit_take),
      .tx_cr_take        (tx_cr_take),
      .rx_ack_valid      (ack_valid),
      .rx_ack_seq        (ack_seq),
      .rx_nak            (nak),
      .rx_ack_e          (ack_e),
      .rx_nak_req        (nak_req),
      .lc_active         (lc_active_q),
      .lc_enter_active   (lc_enter_q),
      .lc_down           (lc_down_q),
      .rg_replay_timeout (replay_timeout),
      .rg_nak_holdoff    (nak_holdoff),
      .rg_retrain_rewinds(retrain_rewinds),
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

  // Every frame that the sender builds goes to a receiver's CRC check, as built, with bits
  // flipped, or replaced by a frame of all zeros or all ones.
  reg [FRAME_W-1:0] flip;
  integer flip_idx;

  always @(*) begin
    flip = {FRAME_W{1'b0}};
    if (CHECK_CRC == 2) begin
      if (use_burst) flip = FRAME_W'(burst) << burst_at;
    end else begin
      for (flip_idx = 0; flip_idx < FLIPS; flip_idx = flip_idx + 1) begin
        if (flip_enable[flip_idx]) flip = flip ^ (FRAME_W'(1) << flip_at[flip_idx*POS_W+:POS_W]);
      end
    end
  end

  always @(*) begin
    assume (frame_kind != 2'd3 && (CHECK_CRC == 1 || frame_kind == 2'd0));
  end

  wire [FRAME_W-1:0] checked_frame = frame_kind == 2'd1 ? {FRAME_W{1'b0}} :
      frame_kind == 2'd2 ? {FRAME_W{1'b1}} : tx_frame_f1 ^ flip;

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
      .ln_rx_frame        (checked_frame),
      .ln_rx_sel          ({FRAME_W * SEL_W{1'b0}}),
      .lc_rx_en           (1'b1),
      .lc_down            (1'b0),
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

  // window as the specification defines it
  wire [SEQ_W-1:0] ack_ptr = u_tx.tx_ack_ptr_q;
  wire [SEQ_W-1:0] send_ptr = u_tx.tx_send_ptr_q;
  wire [SEQ_W-1:0] outstanding = send_ptr - ack_ptr;
  wire [SEQ_W-1:0] ack_offset = ack_seq - ack_ptr;
  wire ack_outside = ack_valid && ack_offset >= outstanding;

  reg ack_outside_q;
  reg down_q;
  reg [SEQ_W-1:0] ack_ptr_q;
  reg [SEQ_W-1:0] outstanding_q;

  always @(posedge clk) begin
    ack_outside_q <= rst_n && ack_outside;
    down_q <= lc_down_q;
    ack_ptr_q <= ack_ptr;
    outstanding_q <= outstanding;
  end

  wire [SEQ_W-1:0] ack_step = ack_ptr - ack_ptr_q;

  generate
    if (CHECK_CRC) begin : g_crc
      fv_crc_detect :
      assert property (@(posedge clk) !rst_n ||
        u_rx.rx_crc_ok_c3 == (frame_kind == 2'd0 && flip == {FRAME_W{1'b0}}));
    end

    if (CHECK_WINDOW && !COVER) begin : g_prove
      // one-port replay buffer
      fv_ram_one_port :
      assert property (@(posedge clk) !rst_n || !(u_tx.tx_ram_write && u_tx.tx_ram_read));

      // a new frame never lands on an entry of the window
      fv_write_free :
      assert property (@(posedge clk) !rst_n || !u_tx.tx_ram_write || tx_window < REPLAY_DEPTH);

      // a replay reads an entry of the window
      fv_read_live :
      assert property (@(posedge clk) !rst_n || !u_tx.tx_ram_read ||
        SEQ_W'(u_tx.tx_replay_seq - u_tx.tx_ack_ptr_f0) < u_tx.tx_window_f0);

      // the window spans A to S and never exceeds the replay buffer
      fv_window_span :
      assert property (@(posedge clk) !rst_n ||
        (tx_window == WIN_W'(outstanding) && tx_window <= REPLAY_DEPTH));

      // an acknowledgment outside the window leaves A where it was
      fv_ack_outside :
      assert property (@(posedge clk) !rst_n || !ack_outside_q || down_q || ack_ptr == ack_ptr_q);

      // A moves forward, never past S
      fv_ack_forward :
      assert property (@(posedge clk) !rst_n || ack_step <= outstanding_q);
    end else begin : g_cover
      c_full_freed :
      cover property (@(posedge clk) rst_n && u_tx.tx_ack_hit && tx_window == REPLAY_DEPTH &&
        ack_offset == REPLAY_DEPTH - 1);

      c_rewind_again :
      cover property (@(posedge clk) rst_n && u_tx.tx_rewind_start && tx_rewinding && lc_active_q);

      c_outside_ack :
      cover property (@(posedge clk) rst_n && ack_outside && tx_window != 0);

      c_wrap_write :
      cover property (@(posedge clk) rst_n && u_tx.tx_ram_write && send_ptr == {SEQ_W{1'b1}});

      c_write_after_read :
      cover property (@(posedge clk) rst_n && u_tx.tx_ram_write && u_tx.tx_replay_f1_q);
    end
  endgenerate

endmodule
