module bn_d2d_txq_formal (
    clk,
    fi_valid,
    fi_vc,
    fi_rest,
    down_start,
    flit_take,
    credit_take,
    fo_valid,
    fo_vc,
    rx_co_credit,
    drain
);

  parameter FLIT_W = 8;
  parameter TXQ_DEPTH = 8;

  // far input buffer depths: VCs 0 to 5 and the two RSP VCs
  parameter DEPTH_LOW = 1;
  parameter DEPTH_RSP = 1;
  parameter COVER = 0;

  localparam SEQ_W = 3;
  localparam LANES = 56;
  localparam LANE_GROUPS = 2;
  localparam GROUP_SPARES = 2;

  `include "bn_d2d_defs.vh"

  localparam TQ_CNT_W = $clog2(TXQ_DEPTH) + 1;
  localparam CREDIT_W = $clog2(DEPTH_LOW + DEPTH_RSP + 1) + 1;
  localparam TOTAL = 6 * DEPTH_LOW + 2 * DEPTH_RSP;
  localparam TOTAL_W = $clog2(TOTAL + 1) + 1;
  localparam SUM_W = TOTAL_W + 4;
  localparam IDX_W = TQ_CNT_W + 1;
  localparam RAM_W = TQ_CNT_W - 1;
  localparam REST_W = LK_FLIT_LO - D2D_VC_W;

  input clk;
  input fi_valid;
  input [D2D_VC_W-1:0] fi_vc;
  input [REST_W-1:0] fi_rest;
  input down_start;
  input flit_take;
  input credit_take;
  input fo_valid;
  input [D2D_VC_W-1:0] fo_vc;
  input [D2D_NUM_VC-1:0] rx_co_credit;
  input [D2D_NUM_VC-1:0] drain;

  function automatic [CREDIT_W-1:0] depth_of;
    input integer vc;
    begin
      depth_of = vc < 6 ? CREDIT_W'(DEPTH_LOW) : CREDIT_W'(DEPTH_RSP);
    end
  endfunction

  // reset in the first cycle only
  reg first_cycle = 1'b1;

  always @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  wire rst_n = !first_cycle;
  wire run = rst_n;

  // DOWN lasts until reset
  reg  lc_down_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      lc_down_q <= 1'b0;
    end else if (down_start) begin
      lc_down_q <= 1'b1;
    end
  end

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

  // the local router frees a slot of its input buffer and pulses its credit in one cycle
  wire [D2D_NUM_VC-1:0] ci_credit = drain & {D2D_NUM_VC{run}};

  // Each flit carries the number of its arrival in its data, so the order of the takes can be
  // checked with a count. The fields between VC and data stay free.
  reg [IDX_W-1:0] arrive_q;
  reg [IDX_W-1:0] take_q;
  wire [LINK_W-1:0] fi_link = {{(FLIT_W - IDX_W) {1'b0}}, arrive_q, fi_rest, fi_vc};

  // the sender takes only what is offered
  wire tx_flit_take = flit_take && tq_flit_valid;
  wire tx_cr_take = credit_take && tq_cr_valid;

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
      .lc_down       (lc_down_q),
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

  wire [D2D_NUM_VC-1:0] co_credit = rx_co_credit | tq_drop_credit;

  // The local router sends only with a credit of the far input buffer. The far end returns one
  // credit at a time, only for a flit that the sender took, on a VC on which the router has a
  // flit outstanding, and only while the receiver runs.
  reg [D2D_NUM_VC*CREDIT_W-1:0] credit_q;
  reg [TOTAL_W-1:0] far_q;
  integer vc_idx;
  reg [TOTAL_W-1:0] returned;
  reg credit_held;
  reg credit_owed;

  always @(*) begin
    returned = {TOTAL_W{1'b0}};
    credit_held = 1'b0;
    credit_owed = 1'b1;
    for (vc_idx = 0; vc_idx < D2D_NUM_VC; vc_idx = vc_idx + 1) begin
      returned = returned + rx_co_credit[vc_idx];
      if (fi_vc == vc_idx && credit_q[vc_idx*CREDIT_W+:CREDIT_W] != {CREDIT_W{1'b0}}) begin
        credit_held = 1'b1;
      end
      if (rx_co_credit[vc_idx] && credit_q[vc_idx*CREDIT_W+:CREDIT_W] == depth_of(vc_idx)) begin
        credit_owed = 1'b0;
      end
    end
  end

  always @(*) begin
    if (fi_valid) assume (run && credit_held);
    assume (returned <= 1 && returned <= far_q && credit_owed);
    if (lc_down_q || !run) assume (rx_co_credit == {D2D_NUM_VC{1'b0}});
  end

  // The far router sends into the local input buffer only with a credit, and it gets a credit
  // back as soon as a frame takes it here, which is earlier than on the link.
  reg [D2D_NUM_VC-1:0] dlv_match;

  genvar vc;
  generate
    for (vc = 0; vc < D2D_NUM_VC; vc = vc + 1) begin : g_vc
      localparam [CREDIT_W-1:0] DEPTH = depth_of(vc);
      wire [CREDIT_W-1:0] count = credit_q[vc*CREDIT_W+:CREDIT_W];
      wire delivered = fo_valid && fo_vc == vc;
      wire credit_sent = tx_cr_take && tq_cr_vc == vc;
      reg [CREDIT_W-1:0] far_credit_q;
      reg [CREDIT_W-1:0] buffer_q;

      always @(posedge clk) begin
        if (!rst_n) begin
          credit_q[vc*CREDIT_W+:CREDIT_W] <= DEPTH;
          far_credit_q <= DEPTH;
          buffer_q <= {CREDIT_W{1'b0}};
        end else begin
          credit_q[vc*CREDIT_W+:CREDIT_W] <= count - (fi_valid && fi_vc == vc) + co_credit[vc];
          far_credit_q <= far_credit_q - delivered + credit_sent;
          buffer_q <= buffer_q + delivered - ci_credit[vc];
        end
      end

      always @(*) begin
        if (delivered) assume (run && !lc_down_q && far_credit_q != {CREDIT_W{1'b0}});
        if (drain[vc]) assume (buffer_q != {CREDIT_W{1'b0}});
      end

      wire [TQ_CNT_W-1:0] pend = u_txq.tq_pend_cnt_q[vc*TQ_CNT_W+:TQ_CNT_W];
      wire [TQ_CNT_W-1:0] dlv = tq_dlv_cnt[vc*TQ_CNT_W+:TQ_CNT_W];

      always @(*) begin
        dlv_match[vc] = SUM_W'(dlv) == SUM_W'(buffer_q) + SUM_W'(pend) &&
            SUM_W'(far_credit_q) + SUM_W'(buffer_q) + SUM_W'(pend) == SUM_W'(DEPTH);
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      far_q <= {TOTAL_W{1'b0}};
    end else begin
      far_q <= far_q + tx_flit_take - returned;
    end
  end

  // accepted flits over all VCs, and the router's credits over all VCs
  reg [SUM_W-1:0] acc_sum;
  reg counts_match;

  always @(*) begin
    acc_sum = {SUM_W{1'b0}};
    counts_match = 1'b1;
    for (vc_idx = 0; vc_idx < D2D_NUM_VC; vc_idx = vc_idx + 1) begin
      acc_sum = acc_sum + tq_acc_cnt[vc_idx*TQ_CNT_W+:TQ_CNT_W];
      if (SUM_W'(tq_acc_cnt[vc_idx*TQ_CNT_W+:TQ_CNT_W]) +
          SUM_W'(credit_q[vc_idx*CREDIT_W+:CREDIT_W]) != SUM_W'(depth_of(
              vc_idx
          ))) begin
        counts_match = 1'b0;
      end
    end
  end

  wire arrive = run && fi_valid && !lc_down_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      arrive_q <= {IDX_W{1'b0}};
      take_q   <= {IDX_W{1'b0}};
    end else if (lc_down_q) begin
      take_q <= arrive_q;
    end else begin
      arrive_q <= arrive_q + arrive;
      take_q   <= take_q + tx_flit_take;
    end
  end

  // Strengthening for the order: the head slot holds the next flit to take, the second slot or
  // the RAM data that lands in it the one after, and the RAM entries from the read pointer on
  // the ones after that.
  wire [IDX_W-1:0] slot0_idx = u_txq.tq_slot0_q[LK_FLIT_LO+:IDX_W];
  wire [LINK_W-1:0] slot1_link = u_txq.tq_landing_q ? u_txq.tq_ram_rdata : u_txq.tq_slot1_q;
  wire [IDX_W-1:0] slot1_idx = slot1_link[LK_FLIT_LO+:IDX_W];
  wire [TQ_CNT_W-1:0] front = TQ_CNT_W'(u_txq.tq_front_q);
  wire [TQ_CNT_W-1:0] in_ram = u_txq.tq_ram_cnt_q;
  wire [TXQ_DEPTH-1:0] entry_ok;

  genvar entry;
  generate
    for (entry = 0; entry < TXQ_DEPTH; entry = entry + 1) begin : g_entry
      localparam [RAM_W-1:0] ENTRY = entry;
      wire [ RAM_W-1:0] place = u_txq.tq_rd_ptr_q + ENTRY;
      wire [LINK_W-1:0] stored = u_txq.u_ram.g_flops.ram_mem_q[place];
      assign entry_ok[entry] = TQ_CNT_W'(entry) >= in_ram ||
          stored[LK_FLIT_LO+:IDX_W] == take_q + IDX_W'(entry + 2);
    end
  endgenerate

  wire [RAM_W-1:0] ram_span = u_txq.tq_wr_ptr_q - u_txq.tq_rd_ptr_q;
  wire order_held = IDX_W'(arrive_q - take_q) == IDX_W'(tq_count) &&
      ram_span == in_ram[RAM_W-1:0] && in_ram < TXQ_DEPTH &&
      (front == 0 || slot0_idx == take_q) && (front < 2 || slot1_idx == take_q + 1'b1) &&
      &entry_ok;
  wire kept = u_txq.tq_store || u_txq.tq_bypass;

  generate
    if (!COVER) begin : g_prove
      // a flit sent with a credit is never lost at the queue
      fv_no_overflow :
      assert property (@(posedge clk) !rst_n || !arrive || kept);

      // every delivered flit is held by the router or its credit is pending, and the far
      // router's credits make up the rest of the buffer
      fv_dlv_count :
      assert property (@(posedge clk) !rst_n || lc_down_q || &dlv_match);

      // flits leave in the order they arrived, each once
      fv_order :
      assert property (@(posedge clk) !rst_n || !tx_flit_take ||
        tq_flit_link[LK_FLIT_LO+:IDX_W] == take_q);

      fv_order_held :
      assert property (@(posedge clk) !rst_n || lc_down_q || order_held);

      fv_count_bound :
      assert property (@(posedge clk) !rst_n || tq_count <= TXQ_DEPTH);

      // strengthening for induction: the router's credits and acc per VC, the queue and the
      // flits at the far end against acc, and the queue's own parts
      fv_credit_acc :
      assert property (@(posedge clk) !rst_n || counts_match);

      fv_queue_acc :
      assert property (@(posedge clk) !rst_n || lc_down_q ||
        (SUM_W'(tq_count) + SUM_W'(far_q) == acc_sum && far_q <= TOTAL));

      fv_queue_parts :
      assert property (@(posedge clk) !rst_n || lc_down_q ||
        (SUM_W'(tq_count) == SUM_W'(u_txq.tq_front_q) + SUM_W'(u_txq.tq_ram_cnt_q) &&
         u_txq.tq_front_q <= 2'd2 && tq_drop_credit == {D2D_NUM_VC{1'b0}} &&
         (u_txq.tq_ram_cnt_q == 0 && !u_txq.tq_landing_q || u_txq.tq_front_q == 2'd2)));
    end else begin : g_cover
      c_full :
      cover property (@(posedge clk) rst_n && tq_count == TXQ_DEPTH && !lc_down_q);

      c_ram_stream :
      cover property (@(posedge clk) rst_n && u_txq.tq_ram_re && u_txq.tq_pop && in_ram > 1);

      c_drop_return :
      cover property (@(posedge clk) rst_n && lc_down_q && tq_drop_credit != {D2D_NUM_VC{1'b0}});
    end
  endgenerate

endmodule
