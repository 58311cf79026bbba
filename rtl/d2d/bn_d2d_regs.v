module bn_d2d_regs (
    clk,
    rst_n,
    run,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    prdata,
    pready,
    pslverr,
    rg_auto_repair,
    rg_retrain,
    rg_lane_exclude,
    rg_replay_timeout,
    rg_nak_holdoff,
    rg_retrain_rewinds,
    rg_train_timeout,
    rg_train_attempts,
    rg_backoff_cycles,
    rg_train_arm,
    rg_repair_threshold,
    rg_repair_window,
    lc_state,
    lc_step,
    lc_attempts,
    lc_been_active,
    lc_rx_map,
    lc_tx_map,
    lc_repaired,
    lc_err,
    lc_err_group,
    lc_ev_retrain,
    lc_ev_train_fail,
    rx_err_state,
    rx_repair_cnt,
    rx_ev_good,
    rx_ev_bad,
    rx_ev_flit,
    rx_ev_nak,
    tx_window,
    tx_rewinding,
    tx_ev_drop,
    tx_ev_frame,
    tx_ev_flit,
    tx_ev_nak,
    tx_ev_rewind,
    tx_ev_timeout,
    tq_count,
    tq_acc_cnt,
    tq_dlv_cnt,
    tq_ev_drop
);

  parameter FLIT_W = 128;
  parameter SEQ_W = 6;
  parameter LANES = 184;
  parameter LANE_GROUPS = 4;
  parameter GROUP_SPARES = 2;
  parameter REPLAY_DEPTH = 32;
  parameter TXQ_DEPTH = 64;

  // reset values of the timer and threshold registers
  parameter REPLAY_TIMEOUT = 64;
  parameter NAK_HOLDOFF = 12;
  parameter RETRAIN_REWINDS = 8;
  parameter TRAIN_TIMEOUT = 1024;
  parameter TRAIN_ATTEMPTS = 4;
  parameter BACKOFF_CYCLES = 4096;
  parameter TRAIN_ARM = 16;
  parameter REPAIR_THRESHOLD = 32;
  parameter REPAIR_WINDOW = 65536;

  `include "bn_d2d_defs.vh"
  `include "bn_d2d_regs.vh"

  localparam TQ_CNT_W = $clog2(TXQ_DEPTH) + 1;
  localparam WIN_W = $clog2(REPLAY_DEPTH) + 1;
  localparam DATA_W = D2D_APB_DATA_W;
  localparam ADDR_W = D2D_APB_ADDR_W;
  localparam CNT_W = 32;
  localparam BYTE_W = 8;
  localparam LANE_PAD_W = LANE_WORDS * DATA_W;
  localparam REPAIR_PAD_W = REPAIR_WORDS * DATA_W;
  localparam REPAIR_USED_W = LANES * REPAIR_CNT_W;
  localparam CREDIT_SUM_W = TQ_CNT_W + $clog2(D2D_NUM_VC);
  localparam DROP_W = ((WIN_W > TQ_CNT_W) ? WIN_W : TQ_CNT_W) + 1;
  localparam WINDOW_FIELD_W = DST_WINDOW_HI - DST_WINDOW_LO + 1;
  localparam TXQ_FIELD_W = DST_TXQ_HI - DST_TXQ_LO + 1;
  localparam GROUP_FIELD_W = DEI_GROUP_HI - DEI_GROUP_LO + 1;
  localparam KIND_W = DEI_KIND_HI - DEI_KIND_LO + 1;

  // address fields
  localparam LANE_SEL_W = 3;
  localparam BLOCK_LO = LANE_SEL_W + 2;
  localparam CNT_SEL_W = 4;
  localparam CNT_BLOCK_LO = CNT_SEL_W + 2;
  localparam REPAIR_SEL_W = 6;
  localparam REPAIR_BLOCK_LO = REPAIR_SEL_W + 2;

  // writes, one decoded enable each
  localparam NUM_WR = 13;
  localparam WR_CTRL = 0;
  localparam WR_REPLAY_TIMEOUT = 1;
  localparam WR_NAK_HOLDOFF = 2;
  localparam WR_RETRAIN_REWINDS = 3;
  localparam WR_TRAIN_TIMEOUT = 4;
  localparam WR_TRAIN_ATTEMPTS = 5;
  localparam WR_BACKOFF_CYCLES = 6;
  localparam WR_TRAIN_ARM = 7;
  localparam WR_REPAIR_THRESHOLD = 8;
  localparam WR_REPAIR_WINDOW = 9;
  localparam WR_ERR_STATUS = 10;
  localparam WR_CNT_CTRL = 11;
  localparam WR_LANE_EXCLUDE = 12;

  localparam [DATA_W-1:0] INFO_WORD = ((LANES % 256) << DINFO_LANES_LO) |
      ((LANE_GROUPS % 16) << DINFO_GROUPS_LO) | ((GROUP_SPARES % 16) << DINFO_SPARES_LO) |
      ((REPLAY_DEPTH % 256) << DINFO_REPLAY_LO) | ((TXQ_DEPTH % 256) << DINFO_TXQ_LO);

  localparam [RTO_W-1:0] RTO_RESET = REPLAY_TIMEOUT[RTO_W-1:0];
  localparam [HOLDOFF_W-1:0] HOLDOFF_RESET = NAK_HOLDOFF[HOLDOFF_W-1:0];
  localparam [REWINDS_W-1:0] REWINDS_RESET = RETRAIN_REWINDS[REWINDS_W-1:0];
  localparam [TTO_W-1:0] TTO_RESET = TRAIN_TIMEOUT[TTO_W-1:0];
  localparam [ATTEMPTS_W-1:0] ATTEMPTS_RESET = TRAIN_ATTEMPTS[ATTEMPTS_W-1:0];
  localparam [BACKOFF_W-1:0] BACKOFF_RESET = BACKOFF_CYCLES[BACKOFF_W-1:0];
  localparam [ARM_W-1:0] ARM_RESET = TRAIN_ARM[ARM_W-1:0];
  localparam [REPAIR_CNT_W-1:0] THRESHOLD_RESET = REPAIR_THRESHOLD[REPAIR_CNT_W-1:0];
  localparam [WINDOW_W-1:0] WINDOW_RESET = REPAIR_WINDOW[WINDOW_W-1:0];

  input clk;
  input rst_n;
  input run;

  // APB slave
  input psel;
  input penable;
  input pwrite;
  input [ADDR_W-1:0] paddr;
  input [DATA_W-1:0] pwdata;
  output [DATA_W-1:0] prdata;
  output pready;
  output pslverr;

  // control
  output rg_auto_repair;
  output rg_retrain;
  output [LANES-1:0] rg_lane_exclude;
  output [RTO_W-1:0] rg_replay_timeout;
  output [HOLDOFF_W-1:0] rg_nak_holdoff;
  output [REWINDS_W-1:0] rg_retrain_rewinds;
  output [TTO_W-1:0] rg_train_timeout;
  output [ATTEMPTS_W-1:0] rg_train_attempts;
  output [BACKOFF_W-1:0] rg_backoff_cycles;
  output [ARM_W-1:0] rg_train_arm;
  output [REPAIR_CNT_W-1:0] rg_repair_threshold;
  output [WINDOW_W-1:0] rg_repair_window;

  // link controller
  input [LS_W-1:0] lc_state;
  input [TS_W-1:0] lc_step;
  input [ATTEMPTS_W-1:0] lc_attempts;
  input lc_been_active;
  input [LANES-1:0] lc_rx_map;
  input [LANES-1:0] lc_tx_map;
  input [LANES-1:0] lc_repaired;
  input [NUM_ERR-1:0] lc_err;
  input [LGROUP_W-1:0] lc_err_group;
  input lc_ev_retrain;
  input lc_ev_train_fail;

  // receiver
  input rx_err_state;
  input [LANES*REPAIR_CNT_W-1:0] rx_repair_cnt;
  input rx_ev_good;
  input rx_ev_bad;
  input rx_ev_flit;
  input rx_ev_nak;

  // sender
  input [WIN_W-1:0] tx_window;
  input tx_rewinding;
  input [WIN_W-1:0] tx_ev_drop;
  input tx_ev_frame;
  input tx_ev_flit;
  input tx_ev_nak;
  input tx_ev_rewind;
  input tx_ev_timeout;

  // TX queue
  input [TQ_CNT_W-1:0] tq_count;
  input [D2D_NUM_VC*TQ_CNT_W-1:0] tq_acc_cnt;
  input [D2D_NUM_VC*TQ_CNT_W-1:0] tq_dlv_cnt;
  input [TQ_CNT_W-1:0] tq_ev_drop;

  // register state
  reg rg_auto_repair_q;
  reg rg_retrain_q;
  reg [LANES-1:0] rg_lane_exclude_q;
  reg [RTO_W-1:0] rg_replay_timeout_q;
  reg [HOLDOFF_W-1:0] rg_nak_holdoff_q;
  reg [REWINDS_W-1:0] rg_retrain_rewinds_q;
  reg [TTO_W-1:0] rg_train_timeout_q;
  reg [ATTEMPTS_W-1:0] rg_train_attempts_q;
  reg [BACKOFF_W-1:0] rg_backoff_cycles_q;
  reg [ARM_W-1:0] rg_train_arm_q;
  reg [REPAIR_CNT_W-1:0] rg_repair_threshold_q;
  reg [WINDOW_W-1:0] rg_repair_window_q;
  reg [NUM_ERR-1:0] er_status_q;
  reg [KIND_W-1:0] er_kind_q;
  reg [LS_W-1:0] er_state_q;
  reg [LGROUP_W-1:0] er_group_q;
  reg [DATA_W-1:0] st_status_q;
  reg [DATA_W-1:0] st_credits_q;
  wire [NUM_CNT*CNT_W-1:0] cn_count_all;

  // lane vectors and repair counters padded to their full register blocks
  wire [LANE_PAD_W-1:0] ap_exclude_pad;
  wire [LANE_PAD_W-1:0] ap_rx_map_pad;
  wire [LANE_PAD_W-1:0] ap_tx_map_pad;
  wire [LANE_PAD_W-1:0] ap_repaired_pad;
  wire [REPAIR_PAD_W-1:0] ap_repair_pad;

  generate
    if (LANES < LANE_PAD_W) begin : g_lane_pad
      assign ap_exclude_pad  = {{(LANE_PAD_W - LANES) {1'b0}}, rg_lane_exclude_q};
      assign ap_rx_map_pad   = {{(LANE_PAD_W - LANES) {1'b0}}, lc_rx_map};
      assign ap_tx_map_pad   = {{(LANE_PAD_W - LANES) {1'b0}}, lc_tx_map};
      assign ap_repaired_pad = {{(LANE_PAD_W - LANES) {1'b0}}, lc_repaired};
    end else begin : g_lane_full
      assign ap_exclude_pad  = rg_lane_exclude_q;
      assign ap_rx_map_pad   = lc_rx_map;
      assign ap_tx_map_pad   = lc_tx_map;
      assign ap_repaired_pad = lc_repaired;
    end

    if (REPAIR_USED_W < REPAIR_PAD_W) begin : g_repair_pad
      assign ap_repair_pad = {{(REPAIR_PAD_W - REPAIR_USED_W) {1'b0}}, rx_repair_cnt};
    end else begin : g_repair_full
      assign ap_repair_pad = rx_repair_cnt;
    end
  endgenerate

  // address decode
  wire ap_aligned = paddr[1:0] == 2'b00;
  wire [LANE_SEL_W-1:0] ap_lane_word = paddr[BLOCK_LO-1:2];
  wire [ADDR_W-BLOCK_LO-1:0] ap_block = paddr[ADDR_W-1:BLOCK_LO];
  wire [CNT_SEL_W-1:0] ap_cnt_sel = paddr[CNT_BLOCK_LO-1:2];
  wire ap_in_cnt = paddr[ADDR_W-1:CNT_BLOCK_LO] == DREG_CNT[ADDR_W-1:CNT_BLOCK_LO];
  wire ap_cnt_mapped = {1'b0, ap_cnt_sel} < NUM_CNT[CNT_SEL_W:0];
  wire [REPAIR_SEL_W-1:0] ap_repair_sel = paddr[REPAIR_BLOCK_LO-1:2];
  wire ap_in_repair = paddr[ADDR_W-1:REPAIR_BLOCK_LO] == DREG_REPAIR_CNT[ADDR_W-1:REPAIR_BLOCK_LO];
  wire ap_in_exclude = ap_block == DREG_LANE_EXCLUDE[ADDR_W-1:BLOCK_LO];
  wire ap_in_rx_map = ap_block == DREG_RX_MAP[ADDR_W-1:BLOCK_LO];
  wire ap_in_tx_map = ap_block == DREG_TX_MAP[ADDR_W-1:BLOCK_LO];
  wire ap_in_repaired = ap_block == DREG_REPAIRED[ADDR_W-1:BLOCK_LO];

  // read words
  reg [CNT_W-1:0] ap_cnt_word;
  reg [DATA_W-1:0] ap_ctrl_word;
  reg [DATA_W-1:0] ap_err_info_word;

  integer index;

  always @(*) begin
    ap_cnt_word = {CNT_W{1'b0}};
    for (index = 0; index < NUM_CNT; index = index + 1) begin
      if (ap_cnt_sel == index[CNT_SEL_W-1:0]) begin
        ap_cnt_word = cn_count_all[index*CNT_W+:CNT_W];
      end
    end

    ap_ctrl_word = {DATA_W{1'b0}};
    ap_ctrl_word[DCTRL_AUTO_REPAIR] = rg_auto_repair_q;

    ap_err_info_word = {DATA_W{1'b0}};
    ap_err_info_word[DEI_KIND_HI:DEI_KIND_LO] = er_kind_q;
    ap_err_info_word[DEI_STATE_HI:DEI_STATE_LO] = er_state_q;
    ap_err_info_word[DEI_GROUP_LO+:LGROUP_W] = er_group_q;
  end

  // Decode, error and read data are taken in the setup phase and answered in the access phase.
  // They are loaded every cycle from the address, direction and data that APB holds from setup
  // to access, so they need no reset and are right in the first cycle after reset.
  reg ap_err;
  reg [NUM_WR-1:0] ap_wr;
  reg [DATA_W-1:0] ap_rdata;

  always @(*) begin
    ap_err = 1'b0;
    ap_wr = {NUM_WR{1'b0}};
    ap_rdata = {DATA_W{1'b0}};

    if (!ap_aligned) begin
      ap_err = 1'b1;
    end else if (ap_in_repair) begin
      if (pwrite) ap_err = 1'b1;
      else ap_rdata = ap_repair_pad[ap_repair_sel*DATA_W+:DATA_W];
    end else if (ap_in_cnt) begin
      if (pwrite || !ap_cnt_mapped) ap_err = 1'b1;
      else ap_rdata = ap_cnt_word;
    end else if (ap_in_exclude) begin
      if (pwrite) ap_wr[WR_LANE_EXCLUDE] = 1'b1;
      else ap_rdata = ap_exclude_pad[ap_lane_word*DATA_W+:DATA_W];
    end else if (ap_in_rx_map || ap_in_tx_map || ap_in_repaired) begin
      if (pwrite) ap_err = 1'b1;
      else if (ap_in_rx_map) ap_rdata = ap_rx_map_pad[ap_lane_word*DATA_W+:DATA_W];
      else if (ap_in_tx_map) ap_rdata = ap_tx_map_pad[ap_lane_word*DATA_W+:DATA_W];
      else ap_rdata = ap_repaired_pad[ap_lane_word*DATA_W+:DATA_W];
    end else begin
      case (paddr)
        DREG_INFO: begin
          if (pwrite) ap_err = 1'b1;
          else ap_rdata = INFO_WORD;
        end
        DREG_CTRL: begin
          if (pwrite) ap_wr[WR_CTRL] = 1'b1;
          else ap_rdata = ap_ctrl_word;
        end
        DREG_STATUS: begin
          if (pwrite) ap_err = 1'b1;
          else ap_rdata = st_status_q;
        end
        DREG_REPLAY_TIMEOUT: begin
          if (pwrite) ap_wr[WR_REPLAY_TIMEOUT] = 1'b1;
          else ap_rdata[RTO_W-1:0] = rg_replay_timeout_q;
        end
        DREG_NAK_HOLDOFF: begin
          if (pwrite) ap_wr[WR_NAK_HOLDOFF] = 1'b1;
          else ap_rdata[HOLDOFF_W-1:0] = rg_nak_holdoff_q;
        end
        DREG_RETRAIN_REWINDS: begin
          if (pwrite) ap_wr[WR_RETRAIN_REWINDS] = 1'b1;
          else ap_rdata[REWINDS_W-1:0] = rg_retrain_rewinds_q;
        end
        DREG_TRAIN_TIMEOUT: begin
          if (pwrite) ap_wr[WR_TRAIN_TIMEOUT] = 1'b1;
          else ap_rdata[TTO_W-1:0] = rg_train_timeout_q;
        end
        DREG_TRAIN_ATTEMPTS: begin
          if (pwrite) ap_wr[WR_TRAIN_ATTEMPTS] = 1'b1;
          else ap_rdata[ATTEMPTS_W-1:0] = rg_train_attempts_q;
        end
        DREG_BACKOFF_CYCLES: begin
          if (pwrite) ap_wr[WR_BACKOFF_CYCLES] = 1'b1;
          else ap_rdata[BACKOFF_W-1:0] = rg_backoff_cycles_q;
        end
        DREG_TRAIN_ARM: begin
          if (pwrite) ap_wr[WR_TRAIN_ARM] = 1'b1;
          else ap_rdata[ARM_W-1:0] = rg_train_arm_q;
        end
        DREG_REPAIR_THRESHOLD: begin
          if (pwrite) ap_wr[WR_REPAIR_THRESHOLD] = 1'b1;
          else ap_rdata[REPAIR_CNT_W-1:0] = rg_repair_threshold_q;
        end
        DREG_REPAIR_WINDOW: begin
          if (pwrite) ap_wr[WR_REPAIR_WINDOW] = 1'b1;
          else ap_rdata[WINDOW_W-1:0] = rg_repair_window_q;
        end
        DREG_ERR_STATUS: begin
          if (pwrite) ap_wr[WR_ERR_STATUS] = 1'b1;
          else ap_rdata[NUM_ERR-1:0] = er_status_q;
        end
        DREG_ERR_INFO: begin
          if (pwrite) ap_err = 1'b1;
          else ap_rdata = ap_err_info_word;
        end
        DREG_CNT_CTRL: begin
          if (pwrite) ap_wr[WR_CNT_CTRL] = 1'b1;
          else ap_err = 1'b1;
        end
        DREG_CREDITS: begin
          if (pwrite) ap_err = 1'b1;
          else ap_rdata = st_credits_q;
        end
        default: ap_err = 1'b1;
      endcase
    end
  end

  reg ap_err_q;
  reg [NUM_WR-1:0] ap_wr_q;
  reg [DATA_W-1:0] ap_rdata_q;

  always @(posedge clk) begin
    ap_err_q   <= ap_err;
    ap_wr_q    <= ap_wr;
    ap_rdata_q <= ap_rdata;
  end

  wire ap_complete = run && psel && penable;
  wire [NUM_WR-1:0] ap_wr_done = ap_complete ? ap_wr_q : {NUM_WR{1'b0}};

  assign pready  = ap_complete;
  assign pslverr = ap_complete && ap_err_q;
  assign prdata  = ap_complete ? ap_rdata_q : {DATA_W{1'b0}};

  // control and timer registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rg_auto_repair_q <= 1'b1;
      rg_retrain_q <= 1'b0;
      rg_replay_timeout_q <= RTO_RESET;
      rg_nak_holdoff_q <= HOLDOFF_RESET;
      rg_retrain_rewinds_q <= REWINDS_RESET;
      rg_train_timeout_q <= TTO_RESET;
      rg_train_attempts_q <= ATTEMPTS_RESET;
      rg_backoff_cycles_q <= BACKOFF_RESET;
      rg_train_arm_q <= ARM_RESET;
      rg_repair_threshold_q <= THRESHOLD_RESET;
      rg_repair_window_q <= WINDOW_RESET;
    end else begin
      rg_retrain_q <= ap_wr_done[WR_CTRL] && pwdata[DCTRL_RETRAIN];
      if (ap_wr_done[WR_CTRL]) rg_auto_repair_q <= pwdata[DCTRL_AUTO_REPAIR];
      if (ap_wr_done[WR_REPLAY_TIMEOUT]) rg_replay_timeout_q <= pwdata[RTO_W-1:0];
      if (ap_wr_done[WR_NAK_HOLDOFF]) rg_nak_holdoff_q <= pwdata[HOLDOFF_W-1:0];
      if (ap_wr_done[WR_RETRAIN_REWINDS]) rg_retrain_rewinds_q <= pwdata[REWINDS_W-1:0];
      if (ap_wr_done[WR_TRAIN_TIMEOUT]) rg_train_timeout_q <= pwdata[TTO_W-1:0];
      if (ap_wr_done[WR_TRAIN_ATTEMPTS]) rg_train_attempts_q <= pwdata[ATTEMPTS_W-1:0];
      if (ap_wr_done[WR_BACKOFF_CYCLES]) rg_backoff_cycles_q <= pwdata[BACKOFF_W-1:0];
      if (ap_wr_done[WR_TRAIN_ARM]) rg_train_arm_q <= pwdata[ARM_W-1:0];
      if (ap_wr_done[WR_REPAIR_THRESHOLD]) rg_repair_threshold_q <= pwdata[REPAIR_CNT_W-1:0];
      if (ap_wr_done[WR_REPAIR_WINDOW]) rg_repair_window_q <= pwdata[WINDOW_W-1:0];
    end
  end

  assign rg_auto_repair = rg_auto_repair_q;
  assign rg_retrain = rg_retrain_q;
  assign rg_replay_timeout = rg_replay_timeout_q;
  assign rg_nak_holdoff = rg_nak_holdoff_q;
  assign rg_retrain_rewinds = rg_retrain_rewinds_q;
  assign rg_train_timeout = rg_train_timeout_q;
  assign rg_train_attempts = rg_train_attempts_q;
  assign rg_backoff_cycles = rg_backoff_cycles_q;
  assign rg_train_arm = rg_train_arm_q;
  assign rg_repair_threshold = rg_repair_threshold_q;
  assign rg_repair_window = rg_repair_window_q;

  // lane exclusions, lane 32k+b at word k bit b
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_exclude
      localparam WORD = lane / DATA_W;
      localparam [LANE_SEL_W-1:0] WORD_SEL = WORD[LANE_SEL_W-1:0];
      localparam BIT = lane % DATA_W;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rg_lane_exclude_q[lane] <= 1'b0;
        end else if (ap_wr_done[WR_LANE_EXCLUDE] && paddr[BLOCK_LO-1:2] == WORD_SEL) begin
          rg_lane_exclude_q[lane] <= pwdata[BIT];
        end
      end
    end
  endgenerate

  assign rg_lane_exclude = rg_lane_exclude_q;

  // status and credit sums, sampled
  reg [DATA_W-1:0] st_status;
  reg [CREDIT_SUM_W-1:0] st_acc_sum;
  reg [CREDIT_SUM_W-1:0] st_dlv_sum;
  wire [WINDOW_FIELD_W-1:0] st_window;
  wire [TXQ_FIELD_W-1:0] st_txq;
  wire [BYTE_W-1:0] st_acc_byte;
  wire [BYTE_W-1:0] st_dlv_byte;

  integer vc;

  always @(*) begin
    st_acc_sum = {CREDIT_SUM_W{1'b0}};
    st_dlv_sum = {CREDIT_SUM_W{1'b0}};
    for (vc = 0; vc < D2D_NUM_VC; vc = vc + 1) begin
      st_acc_sum = st_acc_sum + {{(CREDIT_SUM_W - TQ_CNT_W) {1'b0}}, tq_acc_cnt[vc*TQ_CNT_W+:TQ_CNT_W]};
      st_dlv_sum = st_dlv_sum + {{(CREDIT_SUM_W - TQ_CNT_W) {1'b0}}, tq_dlv_cnt[vc*TQ_CNT_W+:TQ_CNT_W]};
    end
  end

  // fields wider than their slot read all ones
  generate
    if (WIN_W > WINDOW_FIELD_W) begin : g_window_clamp
      assign st_window = |tx_window[WIN_W-1:WINDOW_FIELD_W] ? {WINDOW_FIELD_W{1'b1}} :
          tx_window[WINDOW_FIELD_W-1:0];
    end else begin : g_window_pad
      assign st_window = {{(WINDOW_FIELD_W - WIN_W) {1'b0}}, tx_window};
    end

    if (TQ_CNT_W > TXQ_FIELD_W) begin : g_txq_clamp
      assign st_txq = |tq_count[TQ_CNT_W-1:TXQ_FIELD_W] ? {TXQ_FIELD_W{1'b1}} :
          tq_count[TXQ_FIELD_W-1:0];
    end else begin : g_txq_pad
      assign st_txq = {{(TXQ_FIELD_W - TQ_CNT_W) {1'b0}}, tq_count};
    end

    if (CREDIT_SUM_W > BYTE_W) begin : g_credit_clamp
      assign st_acc_byte = |st_acc_sum[CREDIT_SUM_W-1:BYTE_W] ? {BYTE_W{1'b1}} :
          st_acc_sum[BYTE_W-1:0];
      assign st_dlv_byte = |st_dlv_sum[CREDIT_SUM_W-1:BYTE_W] ? {BYTE_W{1'b1}} :
          st_dlv_sum[BYTE_W-1:0];
    end else begin : g_credit_pad
      assign st_acc_byte = {{(BYTE_W - CREDIT_SUM_W) {1'b0}}, st_acc_sum};
      assign st_dlv_byte = {{(BYTE_W - CREDIT_SUM_W) {1'b0}}, st_dlv_sum};
    end
  endgenerate

  always @(*) begin
    st_status = {DATA_W{1'b0}};
    st_status[DST_STATE_HI:DST_STATE_LO] = lc_state;
    st_status[DST_STEP_HI:DST_STEP_LO] = lc_step;
    st_status[DST_BEEN_ACTIVE] = lc_been_active;
    st_status[DST_RX_ERROR] = rx_err_state;
    st_status[DST_REWINDING] = tx_rewinding;
    st_status[DST_ATTEMPTS_HI:DST_ATTEMPTS_LO] = lc_attempts;
    st_status[DST_WINDOW_HI:DST_WINDOW_LO] = st_window;
    st_status[DST_TXQ_HI:DST_TXQ_LO] = st_txq;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      st_status_q  <= {DATA_W{1'b0}};
      st_credits_q <= {DATA_W{1'b0}};
    end else begin
      st_status_q  <= st_status;
      st_credits_q <= {{(DATA_W - 2 * BYTE_W) {1'b0}}, st_dlv_byte, st_acc_byte};
    end
  end

  // error log: the lowest kind among this cycle's errors, with the group of a lane error
  reg er_found;
  reg [KIND_W-1:0] er_first_kind;
  wire [NUM_ERR-1:0] er_clear = ap_wr_done[WR_ERR_STATUS] ? pwdata[NUM_ERR-1:0] : {NUM_ERR{1'b0}};
  wire [NUM_ERR-1:0] er_kept = er_status_q & ~er_clear;
  wire er_group_kind = er_first_kind == ERR_LANE_EXCESS[KIND_W-1:0] ||
      er_first_kind == ERR_SPARE_FAIL[KIND_W-1:0];

  integer kind;

  always @(*) begin
    er_found = 1'b0;
    er_first_kind = {KIND_W{1'b0}};
    for (kind = NUM_ERR - 1; kind >= 0; kind = kind - 1) begin
      if (lc_err[kind]) begin
        er_found = 1'b1;
        er_first_kind = kind[KIND_W-1:0];
      end
    end
  end

  // The controller registers an error with the transition that it causes, so the state before it
  // is the state of the cycle before.
  reg [LS_W-1:0] er_prev_state_q;

  // A new error wins over a clear of its bit. The record follows whenever no kept bit is set, so
  // it reads zero while ERR_STATUS is zero.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      er_prev_state_q <= LS_RESET;
      er_status_q <= {NUM_ERR{1'b0}};
      er_kind_q <= {KIND_W{1'b0}};
      er_state_q <= {LS_W{1'b0}};
      er_group_q <= {LGROUP_W{1'b0}};
    end else begin
      er_prev_state_q <= lc_state;
      er_status_q <= er_kept | lc_err;
      if (er_kept == {NUM_ERR{1'b0}}) begin
        er_kind_q  <= er_first_kind;
        er_state_q <= er_found ? er_prev_state_q : {LS_W{1'b0}};
        er_group_q <= er_found && er_group_kind ? lc_err_group : {LGROUP_W{1'b0}};
      end
    end
  end

  // counter events, registered
  reg [NUM_CNT-2:0] cn_event_q;
  reg [DROP_W-1:0] cn_drop_q;
  reg cn_clear_q;
  wire cn_clear = ap_wr_done[WR_CNT_CTRL] && pwdata[DCNT_CTRL_CLEAR];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cn_event_q <= {(NUM_CNT - 1) {1'b0}};
      cn_drop_q  <= {DROP_W{1'b0}};
      cn_clear_q <= 1'b0;
    end else begin
      cn_event_q[CNT_FRAMES_TX] <= tx_ev_frame & (lc_state == LS_ACTIVE);
      cn_event_q[CNT_FRAMES_RX] <= rx_ev_good;
      cn_event_q[CNT_FLITS_TX] <= tx_ev_flit;
      cn_event_q[CNT_FLITS_RX] <= rx_ev_flit;
      cn_event_q[CNT_CRC_ERR] <= rx_ev_bad;
      cn_event_q[CNT_NAK_TX] <= tx_ev_nak & (lc_state == LS_ACTIVE);
      cn_event_q[CNT_NAK_RX] <= rx_ev_nak;
      cn_event_q[CNT_REWINDS] <= tx_ev_rewind;
      cn_event_q[CNT_TIMEOUTS] <= tx_ev_timeout;
      cn_event_q[CNT_RETRAINS] <= lc_ev_retrain;
      cn_event_q[CNT_TRAIN_FAILS] <= lc_ev_train_fail;
      cn_drop_q <= {{(DROP_W - WIN_W) {1'b0}}, tx_ev_drop} +
          {{(DROP_W - TQ_CNT_W) {1'b0}}, tq_ev_drop};
      cn_clear_q <= cn_clear;
    end
  end

  // Saturating counters. A clear zeroes them at once and drops the events registered in its
  // own cycle a cycle later, so that the clear wins over an event that meets it.
  genvar counter;
  generate
    for (counter = 0; counter < NUM_CNT; counter = counter + 1) begin : g_counter
      reg [CNT_W-1:0] cn_count_q;
      wire [DROP_W-1:0] cn_inc;
      wire [CNT_W:0] cn_sum = {1'b0, cn_count_q} + {{(CNT_W + 1 - DROP_W) {1'b0}}, cn_inc};

      if (counter == CNT_DROPPED) begin : g_drop
        assign cn_inc = cn_drop_q;
      end else begin : g_event
        assign cn_inc = {{(DROP_W - 1) {1'b0}}, cn_event_q[counter]};
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cn_count_q <= {CNT_W{1'b0}};
        end else if (cn_clear) begin
          cn_count_q <= {CNT_W{1'b0}};
        end else if (cn_clear_q) begin
          cn_count_q <= cn_count_q;
        end else if (cn_sum[CNT_W]) begin
          cn_count_q <= {CNT_W{1'b1}};
        end else begin
          cn_count_q <= cn_sum[CNT_W-1:0];
        end
      end

      assign cn_count_all[counter*CNT_W+:CNT_W] = cn_count_q;
    end
  endgenerate

endmodule
