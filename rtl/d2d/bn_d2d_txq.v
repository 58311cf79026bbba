module bn_d2d_txq (
    clk,
    rst_n,
    run,
    fi_valid,
    fi_link,
    ci_credit,
    lc_down,
    tx_flit_take,
    tx_cr_take,
    fo_valid,
    fo_vc,
    rx_co_credit,
    tq_flit_valid,
    tq_flit_link,
    tq_cr_valid,
    tq_cr_vc,
    tq_drop_credit,
    tq_count,
    tq_epoch_held,
    tq_acc_cnt,
    tq_dlv_cnt,
    tq_ev_drop
);

  parameter FLIT_W = 128;
  parameter SEQ_W = 6;
  parameter LANES = 184;
  parameter LANE_GROUPS = 4;
  parameter GROUP_SPARES = 2;
  parameter TXQ_DEPTH = 64;

  `include "bn_d2d_defs.vh"

  localparam TQ_CNT_W = $clog2(TXQ_DEPTH) + 1;
  localparam TQ_ADDR_W = (TXQ_DEPTH > 1) ? $clog2(TXQ_DEPTH) : 1;
  localparam FRONT_W = 2;
  localparam LAST_ENTRY = TXQ_DEPTH - 1;
  localparam [TQ_CNT_W-1:0] TQ_LIMIT = TXQ_DEPTH[TQ_CNT_W-1:0];
  localparam [TQ_ADDR_W-1:0] TQ_LAST = LAST_ENTRY[TQ_ADDR_W-1:0];
  localparam [FRONT_W-1:0] FRONT_EMPTY = 2'd0;
  localparam [FRONT_W-1:0] FRONT_ONE = 2'd1;
  localparam [FRONT_W-1:0] FRONT_FULL = 2'd2;

  input clk;
  input rst_n;
  input run;

  // router side
  input fi_valid;
  input [LINK_W-1:0] fi_link;
  input [D2D_NUM_VC-1:0] ci_credit;
  input fo_valid;
  input [D2D_VC_W-1:0] fo_vc;
  input [D2D_NUM_VC-1:0] rx_co_credit;

  // link controller and sender
  input lc_down;
  input tx_flit_take;
  input tx_cr_take;

  // offers to the sender
  output tq_flit_valid;
  output [LINK_W-1:0] tq_flit_link;
  output tq_cr_valid;
  output [D2D_VC_W-1:0] tq_cr_vc;

  // credit return in DOWN, status and events
  output [D2D_NUM_VC-1:0] tq_drop_credit;
  output [TQ_CNT_W-1:0] tq_count;
  output [NUM_EPOCHS-1:0] tq_epoch_held;
  output [D2D_NUM_VC*TQ_CNT_W-1:0] tq_acc_cnt;
  output [D2D_NUM_VC*TQ_CNT_W-1:0] tq_dlv_cnt;
  output [TQ_CNT_W-1:0] tq_ev_drop;

  // Entries sit in a front of two flop slots and, behind them, in the RAM. A RAM read reserves
  // the front slot that its data lands in a cycle later. Entries go to the RAM only while the
  // front is full, so the head slot is always loaded when the queue is not empty.
  reg [LINK_W-1:0] tq_slot0_q;
  reg [LINK_W-1:0] tq_slot1_q;
  reg [FRONT_W-1:0] tq_front_q;
  reg tq_landing_q;
  reg [TQ_CNT_W-1:0] tq_ram_cnt_q;
  reg [TQ_ADDR_W-1:0] tq_wr_ptr_q;
  reg [TQ_ADDR_W-1:0] tq_rd_ptr_q;
  reg [TQ_CNT_W-1:0] tq_count_q;
  reg [NUM_EPOCHS*TQ_CNT_W-1:0] tq_epoch_cnt_q;

  wire [LINK_W-1:0] tq_ram_rdata;

  // arrivals
  wire tq_arrive = run && fi_valid;
  wire [D2D_VC_W-1:0] tq_arrive_vc = fi_link[LK_VC_HI:LK_VC_LO];
  wire tq_empty = tq_front_q == FRONT_EMPTY;

  // flit offer, with the arriving flit passed straight through while the queue is empty
  assign tq_flit_valid = run && !lc_down && (!tq_empty || fi_valid);
  assign tq_flit_link  = tq_empty ? fi_link : tq_slot0_q;

  wire tq_pop = tx_flit_take && !tq_empty;
  wire tq_bypass = tx_flit_take && tq_empty;
  wire tq_room = tq_count_q < TQ_LIMIT || tq_pop;
  wire tq_store = tq_arrive && !lc_down && !tq_bypass && tq_room;

  // front slots left after this cycle's pop
  wire [FRONT_W-1:0] tq_front_left = tq_front_q - {{(FRONT_W - 1) {1'b0}}, tq_pop};
  wire tq_front_open = tq_front_left != FRONT_FULL;
  wire tq_ram_empty = tq_ram_cnt_q == {TQ_CNT_W{1'b0}};
  wire tq_direct = tq_store && tq_ram_empty && tq_front_open;
  wire tq_ram_we = tq_store && !tq_direct;
  wire tq_ram_re = !lc_down && !tq_ram_empty && tq_front_open;

  bn_ram_1r1w #(
      .DEPTH(TXQ_DEPTH),
      .WIDTH(LINK_W)
  ) u_ram (
      .clk      (clk),
      .ram_we   (tq_ram_we),
      .ram_waddr(tq_wr_ptr_q),
      .ram_wdata(fi_link),
      .ram_re   (tq_ram_re),
      .ram_raddr(tq_rd_ptr_q),
      .ram_rdata(tq_ram_rdata)
  );

  // the only slot a read can land in is slot 1, because a read leaves the front full
  wire [LINK_W-1:0] tq_slot1_now = tq_landing_q ? tq_ram_rdata : tq_slot1_q;

  always @(posedge clk) begin
    if (tq_pop) begin
      tq_slot0_q <= tq_front_q == FRONT_ONE ? fi_link : tq_slot1_now;
    end else if (tq_direct && tq_front_q == FRONT_EMPTY) begin
      tq_slot0_q <= fi_link;
    end

    if (tq_direct && tq_front_left == FRONT_ONE) begin
      tq_slot1_q <= fi_link;
    end else if (tq_landing_q) begin
      tq_slot1_q <= tq_ram_rdata;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tq_front_q   <= FRONT_EMPTY;
      tq_landing_q <= 1'b0;
      tq_ram_cnt_q <= {TQ_CNT_W{1'b0}};
      tq_wr_ptr_q  <= {TQ_ADDR_W{1'b0}};
      tq_rd_ptr_q  <= {TQ_ADDR_W{1'b0}};
      tq_count_q   <= {TQ_CNT_W{1'b0}};
    end else if (lc_down) begin
      tq_front_q   <= FRONT_EMPTY;
      tq_landing_q <= 1'b0;
      tq_ram_cnt_q <= {TQ_CNT_W{1'b0}};
      tq_wr_ptr_q  <= {TQ_ADDR_W{1'b0}};
      tq_rd_ptr_q  <= {TQ_ADDR_W{1'b0}};
      tq_count_q   <= {TQ_CNT_W{1'b0}};
    end else begin
      tq_front_q <= tq_front_left + {{(FRONT_W - 1) {1'b0}}, tq_direct || tq_ram_re};
      tq_landing_q <= tq_ram_re;
      tq_ram_cnt_q <= tq_ram_cnt_q + {{(TQ_CNT_W - 1) {1'b0}}, tq_ram_we} -
          {{(TQ_CNT_W - 1) {1'b0}}, tq_ram_re};
      if (tq_ram_we) begin
        tq_wr_ptr_q <= tq_wr_ptr_q == TQ_LAST ? {TQ_ADDR_W{1'b0}} : tq_wr_ptr_q + 1'b1;
      end
      if (tq_ram_re) begin
        tq_rd_ptr_q <= tq_rd_ptr_q == TQ_LAST ? {TQ_ADDR_W{1'b0}} : tq_rd_ptr_q + 1'b1;
      end
      tq_count_q <= tq_count_q + {{(TQ_CNT_W - 1) {1'b0}}, tq_store} -
          {{(TQ_CNT_W - 1) {1'b0}}, tq_pop};
    end
  end

  assign tq_count = tq_count_q;

  // flits of each epoch in the queue
  genvar epoch;
  generate
    for (epoch = 0; epoch < NUM_EPOCHS; epoch = epoch + 1) begin : g_epoch
      wire tq_epoch_in = tq_store && fi_link[LK_EPOCH] == epoch;
      wire tq_epoch_out = tq_pop && tq_slot0_q[LK_EPOCH] == epoch;
      wire [TQ_CNT_W-1:0] tq_epoch_cnt = tq_epoch_cnt_q[epoch*TQ_CNT_W+:TQ_CNT_W];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tq_epoch_cnt_q[epoch*TQ_CNT_W+:TQ_CNT_W] <= {TQ_CNT_W{1'b0}};
        end else if (lc_down) begin
          tq_epoch_cnt_q[epoch*TQ_CNT_W+:TQ_CNT_W] <= {TQ_CNT_W{1'b0}};
        end else begin
          tq_epoch_cnt_q[epoch*TQ_CNT_W+:TQ_CNT_W] <= tq_epoch_cnt +
              {{(TQ_CNT_W - 1) {1'b0}}, tq_epoch_in} - {{(TQ_CNT_W - 1) {1'b0}}, tq_epoch_out};
        end
      end

      assign tq_epoch_held[epoch] = tq_epoch_cnt != {TQ_CNT_W{1'b0}};
    end
  endgenerate

  // the queue's contents on the first DOWN cycle, then every flit that arrives
  assign tq_ev_drop = lc_down ? tq_count_q + {{(TQ_CNT_W - 1) {1'b0}}, tq_arrive} :
      {TQ_CNT_W{1'b0}};

  // credit offer, round robin over VCs with a pending credit or one arriving now
  reg [D2D_NUM_VC*TQ_CNT_W-1:0] tq_pend_cnt_q;
  wire [D2D_NUM_VC-1:0] tq_ci_credit = run ? ci_credit : {D2D_NUM_VC{1'b0}};
  wire [D2D_NUM_VC-1:0] tq_cr_req;
  wire [D2D_NUM_VC-1:0] tq_cr_gnt;
  reg [D2D_VC_W-1:0] tq_cr_gnt_vc;

  bn_rr_arb #(
      .N(D2D_NUM_VC)
  ) u_cr_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .arb_req(tq_cr_req),
      .arb_adv(tx_cr_take),
      .arb_gnt(tq_cr_gnt)
  );

  integer vc_idx;

  always @(*) begin
    tq_cr_gnt_vc = {D2D_VC_W{1'b0}};
    for (vc_idx = 0; vc_idx < D2D_NUM_VC; vc_idx = vc_idx + 1) begin
      if (tq_cr_gnt[vc_idx]) tq_cr_gnt_vc = vc_idx[D2D_VC_W-1:0];
    end
  end

  assign tq_cr_valid = |tq_cr_req;
  assign tq_cr_vc = tq_cr_gnt_vc;

  // per-VC counts and credit return in DOWN
  reg [D2D_NUM_VC*TQ_CNT_W-1:0] tq_acc_cnt_q;
  reg [D2D_NUM_VC*TQ_CNT_W-1:0] tq_dlv_cnt_q;
  reg [D2D_NUM_VC-1:0] tq_drop_credit_q;

  wire [D2D_NUM_VC-1:0] tq_co_credit = rx_co_credit | tq_drop_credit_q;

  genvar vc;
  generate
    for (vc = 0; vc < D2D_NUM_VC; vc = vc + 1) begin : g_vc
      wire [TQ_CNT_W-1:0] tq_pend = tq_pend_cnt_q[vc*TQ_CNT_W+:TQ_CNT_W];
      wire [TQ_CNT_W-1:0] tq_acc = tq_acc_cnt_q[vc*TQ_CNT_W+:TQ_CNT_W];
      wire [TQ_CNT_W-1:0] tq_dlv = tq_dlv_cnt_q[vc*TQ_CNT_W+:TQ_CNT_W];
      wire tq_cr_sent = tx_cr_take && tq_cr_gnt[vc];
      wire tq_acc_in = tq_arrive && tq_arrive_vc == vc;
      wire tq_dlv_in = fo_valid && fo_vc == vc;
      wire [TQ_CNT_W-1:0] tq_acc_next = tq_acc + {{(TQ_CNT_W - 1) {1'b0}}, tq_acc_in} -
          {{(TQ_CNT_W - 1) {1'b0}}, tq_co_credit[vc]};

      assign tq_cr_req[vc] = !lc_down && (tq_pend != {TQ_CNT_W{1'b0}} || tq_ci_credit[vc]);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tq_pend_cnt_q[vc*TQ_CNT_W+:TQ_CNT_W] <= {TQ_CNT_W{1'b0}};
          tq_acc_cnt_q[vc*TQ_CNT_W+:TQ_CNT_W] <= {TQ_CNT_W{1'b0}};
          tq_dlv_cnt_q[vc*TQ_CNT_W+:TQ_CNT_W] <= {TQ_CNT_W{1'b0}};
          tq_drop_credit_q[vc] <= 1'b0;
        end else begin
          // the credits of delivered flits are never sent in DOWN
          if (lc_down) begin
            tq_pend_cnt_q[vc*TQ_CNT_W+:TQ_CNT_W] <= {TQ_CNT_W{1'b0}};
            tq_dlv_cnt_q[vc*TQ_CNT_W+:TQ_CNT_W]  <= {TQ_CNT_W{1'b0}};
          end else begin
            tq_pend_cnt_q[vc*TQ_CNT_W+:TQ_CNT_W] <= tq_pend +
                {{(TQ_CNT_W - 1) {1'b0}}, tq_ci_credit[vc]} - {{(TQ_CNT_W - 1) {1'b0}}, tq_cr_sent};
            tq_dlv_cnt_q[vc*TQ_CNT_W+:TQ_CNT_W] <= tq_dlv + {{(TQ_CNT_W - 1) {1'b0}}, tq_dlv_in} -
                {{(TQ_CNT_W - 1) {1'b0}}, tq_cr_sent};
          end
          tq_acc_cnt_q[vc*TQ_CNT_W+:TQ_CNT_W] <= tq_acc_next;
          tq_drop_credit_q[vc] <= lc_down && tq_acc_next != {TQ_CNT_W{1'b0}};
        end
      end
    end
  endgenerate

  assign tq_drop_credit = tq_drop_credit_q;
  assign tq_acc_cnt = tq_acc_cnt_q;
  assign tq_dlv_cnt = tq_dlv_cnt_q;

endmodule
