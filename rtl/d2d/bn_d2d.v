module bn_d2d (
    clk,
    rst_n,
    psel,
    penable,
    pwrite,
    paddr,
    pwdata,
    prdata,
    pready,
    pslverr,
    fi_valid,
    fi_vc,
    fi_head,
    fi_tail,
    fi_epoch,
    fi_la,
    fi_flit,
    co_credit,
    fo_valid,
    fo_vc,
    fo_head,
    fo_tail,
    fo_epoch,
    fo_la,
    fo_flit,
    ci_credit,
    tx_lane,
    rx_lane,
    st_link_up,
    st_link_down,
    st_epoch_held
);

  parameter FLIT_W = 128;
  parameter SEQ_W = 6;
  parameter LANES = 184;
  parameter LANE_GROUPS = 4;
  parameter GROUP_SPARES = 2;
  parameter REPLAY_DEPTH = 32;
  parameter TXQ_DEPTH = 64;
  parameter PATTERN_CYCLES = 128;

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

  input clk;
  input rst_n;

  // APB slave
  input psel;
  input penable;
  input pwrite;
  input [D2D_APB_ADDR_W-1:0] paddr;
  input [D2D_APB_DATA_W-1:0] pwdata;
  output [D2D_APB_DATA_W-1:0] prdata;
  output pready;
  output pslverr;

  // local router's output link and its credits
  input fi_valid;
  input [D2D_VC_W-1:0] fi_vc;
  input fi_head;
  input fi_tail;
  input fi_epoch;
  input [D2D_LA_W-1:0] fi_la;
  input [FLIT_W-1:0] fi_flit;
  output [D2D_NUM_VC-1:0] co_credit;

  // local router's input link and its credits
  output fo_valid;
  output [D2D_VC_W-1:0] fo_vc;
  output fo_head;
  output fo_tail;
  output fo_epoch;
  output [D2D_LA_W-1:0] fo_la;
  output [FLIT_W-1:0] fo_flit;
  input [D2D_NUM_VC-1:0] ci_credit;

  // bond
  output [LANES-1:0] tx_lane;
  input [LANES-1:0] rx_lane;

  // status
  output st_link_up;
  output st_link_down;
  output [NUM_EPOCHS-1:0] st_epoch_held;

  wire rs_rst_n;
  wire rs_run;

  wire [LINK_W-1:0] fi_link;
  wire [LINK_W-1:0] fo_link;

  // registers
  wire rg_auto_repair;
  wire rg_retrain;
  wire [LANES-1:0] rg_lane_exclude;
  wire [RTO_W-1:0] rg_replay_timeout;
  wire [HOLDOFF_W-1:0] rg_nak_holdoff;
  wire [REWINDS_W-1:0] rg_retrain_rewinds;
  wire [TTO_W-1:0] rg_train_timeout;
  wire [ATTEMPTS_W-1:0] rg_train_attempts;
  wire [BACKOFF_W-1:0] rg_backoff_cycles;
  wire [ARM_W-1:0] rg_train_arm;
  wire [REPAIR_CNT_W-1:0] rg_repair_threshold;
  wire [WINDOW_W-1:0] rg_repair_window;

  // TX queue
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

  // sender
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

  // lane repair
  wire [LANES-1:0] ln_rx_raw;
  wire [FRAME_W-1:0] ln_rx_frame;
  wire [FRAME_W*SEL_W-1:0] ln_rx_sel;

  // receiver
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

  // link controller
  wire [LS_W-1:0] lc_state;
  wire [TS_W-1:0] lc_step;
  wire [ATTEMPTS_W-1:0] lc_attempts;
  wire lc_been_active;
  wire lc_tx_frame;
  wire [LANES-1:0] lc_tx_pat;
  wire lc_rx_en;
  wire lc_active;
  wire lc_enter_active;
  wire lc_down;
  wire lc_map_load;
  wire [LANES-1:0] lc_rx_map;
  wire [LANES-1:0] lc_tx_map;
  wire [LANES-1:0] lc_repaired;
  wire lc_link_up;
  wire lc_link_down;
  wire [NUM_ERR-1:0] lc_err;
  wire [LGROUP_W-1:0] lc_err_group;
  wire lc_ev_retrain;
  wire lc_ev_train_fail;

  assign fi_link = {fi_flit, fi_la, fi_epoch, fi_tail, fi_head, fi_vc};

  assign fo_vc = fo_link[LK_VC_HI:LK_VC_LO];
  assign fo_head = fo_link[LK_HEAD];
  assign fo_tail = fo_link[LK_TAIL];
  assign fo_epoch = fo_link[LK_EPOCH];
  assign fo_la = fo_link[LK_LA_HI:LK_LA_LO];
  assign fo_flit = fo_link[LK_FLIT_LO+:FLIT_W];

  // both sources come from registers, and only one of them is active outside DOWN
  assign co_credit = rx_co_credit | tq_drop_credit;

  assign st_link_up = lc_link_up;
  assign st_link_down = lc_link_down;
  assign st_epoch_held = tq_epoch_held | tx_epoch_held;

  bn_reset_sync_clk u_reset_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .rs_rst_n(rs_rst_n),
      .rs_run  (rs_run)
  );

  bn_d2d_txq #(
      .FLIT_W   (FLIT_W),
      .TXQ_DEPTH(TXQ_DEPTH)
  ) u_txq (
      .clk          (clk),
      .rst_n        (rs_rst_n),
      .run          (rs_run),
      .fi_valid     (fi_valid),
      .fi_link      (fi_link),
      .ci_credit    (ci_credit),
      .lc_down      (lc_down),
      .tx_flit_take (tx_flit_take),
      .tx_cr_take   (tx_cr_take),
      .fo_valid     (fo_valid),
      .fo_vc        (fo_vc),
      .rx_co_credit (rx_co_credit),
      .tq_flit_valid(tq_flit_valid),
      .tq_flit_link (tq_flit_link),
      .tq_cr_valid  (tq_cr_valid),
      .tq_cr_vc     (tq_cr_vc),
      .tq_drop_credit(tq_drop_credit),
      .tq_count     (tq_count),
      .tq_epoch_held(tq_epoch_held),
      .tq_acc_cnt   (tq_acc_cnt),
      .tq_dlv_cnt   (tq_dlv_cnt),
      .tq_ev_drop   (tq_ev_drop)
  );

  bn_d2d_tx #(
      .FLIT_W      (FLIT_W),
      .SEQ_W       (SEQ_W),
      .LANES       (LANES),
      .LANE_GROUPS (LANE_GROUPS),
      .GROUP_SPARES(GROUP_SPARES),
      .REPLAY_DEPTH(REPLAY_DEPTH)
  ) u_tx (
      .clk               (clk),
      .rst_n             (rs_rst_n),
      .run               (rs_run),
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
      .lc_active         (lc_active),
      .lc_enter_active   (lc_enter_active),
      .lc_down           (lc_down),
      .rg_replay_timeout (rg_replay_timeout),
      .rg_nak_holdoff    (rg_nak_holdoff),
      .rg_retrain_rewinds(rg_retrain_rewinds),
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

  bn_d2d_lanes #(
      .FLIT_W      (FLIT_W),
      .SEQ_W       (SEQ_W),
      .LANES       (LANES),
      .LANE_GROUPS (LANE_GROUPS),
      .GROUP_SPARES(GROUP_SPARES)
  ) u_lanes (
      .clk        (clk),
      .rst_n      (rs_rst_n),
      .run        (rs_run),
      .tx_frame_f1(tx_frame_f1),
      .lc_tx_frame(lc_tx_frame),
      .lc_tx_pat  (lc_tx_pat),
      .lc_map_load(lc_map_load),
      .lc_rx_map  (lc_rx_map),
      .lc_tx_map  (lc_tx_map),
      .tx_lane    (tx_lane),
      .rx_lane    (rx_lane),
      .ln_rx_raw  (ln_rx_raw),
      .ln_rx_frame(ln_rx_frame),
      .ln_rx_sel  (ln_rx_sel)
  );

  bn_d2d_rx #(
      .FLIT_W      (FLIT_W),
      .SEQ_W       (SEQ_W),
      .LANES       (LANES),
      .LANE_GROUPS (LANE_GROUPS),
      .GROUP_SPARES(GROUP_SPARES)
  ) u_rx (
      .clk                (clk),
      .rst_n              (rs_rst_n),
      .run                (rs_run),
      .ln_rx_frame        (ln_rx_frame),
      .ln_rx_sel          (ln_rx_sel),
      .lc_rx_en           (lc_rx_en),
      .lc_down            (lc_down),
      .rg_repair_threshold(rg_repair_threshold),
      .rg_repair_window   (rg_repair_window),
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

  bn_d2d_ctl #(
      .FLIT_W        (FLIT_W),
      .SEQ_W         (SEQ_W),
      .LANES         (LANES),
      .LANE_GROUPS   (LANE_GROUPS),
      .GROUP_SPARES  (GROUP_SPARES),
      .PATTERN_CYCLES(PATTERN_CYCLES)
  ) u_ctl (
      .clk              (clk),
      .rst_n            (rs_rst_n),
      .run              (rs_run),
      .ln_rx_raw        (ln_rx_raw),
      .rx_bad           (rx_bad),
      .rx_good          (rx_good),
      .rx_at_thr        (rx_at_thr),
      .tx_retrain_req   (tx_retrain_req),
      .rg_retrain       (rg_retrain),
      .rg_auto_repair   (rg_auto_repair),
      .rg_lane_exclude  (rg_lane_exclude),
      .rg_train_timeout (rg_train_timeout),
      .rg_train_attempts(rg_train_attempts),
      .rg_backoff_cycles(rg_backoff_cycles),
      .rg_train_arm     (rg_train_arm),
      .lc_state         (lc_state),
      .lc_step          (lc_step),
      .lc_attempts      (lc_attempts),
      .lc_been_active   (lc_been_active),
      .lc_tx_frame      (lc_tx_frame),
      .lc_tx_pat        (lc_tx_pat),
      .lc_rx_en         (lc_rx_en),
      .lc_active        (lc_active),
      .lc_enter_active  (lc_enter_active),
      .lc_down          (lc_down),
      .lc_map_load      (lc_map_load),
      .lc_rx_map        (lc_rx_map),
      .lc_tx_map        (lc_tx_map),
      .lc_repaired      (lc_repaired),
      .lc_link_up       (lc_link_up),
      .lc_link_down     (lc_link_down),
      .lc_err           (lc_err),
      .lc_err_group     (lc_err_group),
      .lc_ev_retrain    (lc_ev_retrain),
      .lc_ev_train_fail (lc_ev_train_fail)
  );

  bn_d2d_regs #(
      .FLIT_W          (FLIT_W),
      .SEQ_W           (SEQ_W),
      .LANES           (LANES),
      .LANE_GROUPS     (LANE_GROUPS),
      .GROUP_SPARES    (GROUP_SPARES),
      .REPLAY_DEPTH    (REPLAY_DEPTH),
      .TXQ_DEPTH       (TXQ_DEPTH),
      .REPLAY_TIMEOUT  (REPLAY_TIMEOUT),
      .NAK_HOLDOFF     (NAK_HOLDOFF),
      .RETRAIN_REWINDS (RETRAIN_REWINDS),
      .TRAIN_TIMEOUT   (TRAIN_TIMEOUT),
      .TRAIN_ATTEMPTS  (TRAIN_ATTEMPTS),
      .BACKOFF_CYCLES  (BACKOFF_CYCLES),
      .TRAIN_ARM       (TRAIN_ARM),
      .REPAIR_THRESHOLD(REPAIR_THRESHOLD),
      .REPAIR_WINDOW   (REPAIR_WINDOW)
  ) u_regs (
      .clk                (clk),
      .rst_n              (rs_rst_n),
      .run                (rs_run),
      .psel               (psel),
      .penable            (penable),
      .pwrite             (pwrite),
      .paddr              (paddr),
      .pwdata             (pwdata),
      .prdata             (prdata),
      .pready             (pready),
      .pslverr            (pslverr),
      .rg_auto_repair     (rg_auto_repair),
      .rg_retrain         (rg_retrain),
      .rg_lane_exclude    (rg_lane_exclude),
      .rg_replay_timeout  (rg_replay_timeout),
      .rg_nak_holdoff     (rg_nak_holdoff),
      .rg_retrain_rewinds (rg_retrain_rewinds),
      .rg_train_timeout   (rg_train_timeout),
      .rg_train_attempts  (rg_train_attempts),
      .rg_backoff_cycles  (rg_backoff_cycles),
      .rg_train_arm       (rg_train_arm),
      .rg_repair_threshold(rg_repair_threshold),
      .rg_repair_window   (rg_repair_window),
      .lc_state           (lc_state),
      .lc_step            (lc_step),
      .lc_attempts        (lc_attempts),
      .lc_been_active     (lc_been_active),
      .lc_rx_map          (lc_rx_map),
      .lc_tx_map          (lc_tx_map),
      .lc_repaired        (lc_repaired),
      .lc_err             (lc_err),
      .lc_err_group       (lc_err_group),
      .lc_ev_retrain      (lc_ev_retrain),
      .lc_ev_train_fail   (lc_ev_train_fail),
      .rx_err_state       (rx_err_state),
      .rx_repair_cnt      (rx_repair_cnt),
      .rx_ev_good         (rx_ev_good),
      .rx_ev_bad          (rx_ev_bad),
      .rx_ev_flit         (rx_ev_flit),
      .rx_ev_nak          (rx_ev_nak),
      .tx_window          (tx_window),
      .tx_rewinding       (tx_rewinding),
      .tx_ev_drop         (tx_ev_drop),
      .tx_ev_frame        (tx_ev_frame),
      .tx_ev_flit         (tx_ev_flit),
      .tx_ev_nak          (tx_ev_nak),
      .tx_ev_rewind       (tx_ev_rewind),
      .tx_ev_timeout      (tx_ev_timeout),
      .tq_count           (tq_count),
      .tq_acc_cnt         (tq_acc_cnt),
      .tq_dlv_cnt         (tq_dlv_cnt),
      .tq_ev_drop         (tq_ev_drop)
  );

endmodule
