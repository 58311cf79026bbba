module bn_home_tt (
    clk,
    rst_n,
    iq_valid,
    iq_src,
    iq_op,
    iq_addr,
    iq_bad,
    dr_init_done,
    tt_alloc_ready,
    tt_cand_valid,
    tt_cand_idx,
    tt_cand_op,
    tt_cand_src,
    tt_cand_addr,
    tt_cand_blocked,
    tt_cand_set_busy,
    dr_d0_go,
    dr_d0_wait,
    dr_set_busy,
    tt_way_hold,
    tt_set_all,
    tt_way_all,
    tt_free_valid,
    tt_free_idx,
    dr_d4_valid,
    dr_d4_idx,
    dr_d4_wait,
    dr_d4_wait_kind,
    dr_d4_wait_rec,
    dr_d4_err,
    dr_d4_way,
    dr_d4_hold_way,
    dr_d4_snp,
    dr_d4_snp_data,
    dr_d4_rd,
    dr_d4_rd_clean,
    dr_d4_rsp,
    dr_d4_rsp_op,
    dr_d4_wb,
    dr_d4_wb_keep,
    dr_binv_valid,
    dr_binv_idx,
    dr_binv_addr,
    dr_binv_data,
    sn_cnt_valid,
    sn_cnt_idx,
    sn_cnt_acks,
    tt_addr_all,
    tt_src_all,
    tt_live,
    tt_exp_ack,
    tt_exp_data,
    tt_exp_cack,
    tt_exp_wbd,
    tt_wbd_keep,
    tt_binv,
    ri_ev_valid,
    ri_ev_idx,
    ri_ev_kind,
    ri_ev_data,
    tt_need_rd,
    tt_need_wr,
    mi_rd_take_valid,
    mi_rd_take_idx,
    mi_rd_done_valid,
    mi_rd_done_idx,
    mi_wr_take_valid,
    mi_wr_take_idx,
    mi_wr_done_valid,
    mi_wr_done_idx,
    tt_rsp_valid,
    tt_rsp_idx,
    tt_rsp_op,
    tt_rsp_dst,
    tt_rsp_addr,
    ro_take,
    ro_sent_valid,
    ro_sent_idx,
    tt_used,
    tt_binv_used
);

  parameter SET_W = 8;
  parameter WAY_W = 3;
  parameter TT_ENTRIES = 32;
  parameter TT_BINV_KEEP = 8;

  `include "bn_defs.vh"
  `include "bn_home_defs.vh"

  localparam TT_REQ_MAX = TT_ENTRIES - TT_BINV_KEEP;
  localparam TT_CNT_W = $clog2(TT_ENTRIES) + 1;
  localparam [TT_ENTRIES-1:0] ONE = {{(TT_ENTRIES - 1) {1'b0}}, 1'b1};

  input clk;
  input rst_n;

  // intake
  input iq_valid;
  input [NODE_W-1:0] iq_src;
  input [OP_W-1:0] iq_op;
  input [ADDR_W-1:0] iq_addr;
  input iq_bad;
  input dr_init_done;
  output tt_alloc_ready;

  // D0 candidate
  output tt_cand_valid;
  output [TT_IDX_W-1:0] tt_cand_idx;
  output [OP_W-1:0] tt_cand_op;
  output [NODE_W-1:0] tt_cand_src;
  output [ADDR_W-1:0] tt_cand_addr;
  output tt_cand_blocked;
  output tt_cand_set_busy;
  input dr_d0_go;
  input dr_d0_wait;
  input [TT_ENTRIES-1:0] dr_set_busy;

  // ways held and the entry for a back-invalidation
  output [TT_ENTRIES-1:0] tt_way_hold;
  output [TT_ENTRIES*SET_W-1:0] tt_set_all;
  output [TT_ENTRIES*WAY_W-1:0] tt_way_all;
  output tt_free_valid;
  output [TT_IDX_W-1:0] tt_free_idx;

  // D4 outcome
  input dr_d4_valid;
  input [TT_IDX_W-1:0] dr_d4_idx;
  input dr_d4_wait;
  input [WAIT_W-1:0] dr_d4_wait_kind;
  input [TT_IDX_W-1:0] dr_d4_wait_rec;
  input dr_d4_err;
  input [WAY_W-1:0] dr_d4_way;
  input dr_d4_hold_way;
  input dr_d4_snp;
  input dr_d4_snp_data;
  input dr_d4_rd;
  input dr_d4_rd_clean;
  input dr_d4_rsp;
  input [OP_W-1:0] dr_d4_rsp_op;
  input dr_d4_wb;
  input dr_d4_wb_keep;
  input dr_binv_valid;
  input [TT_IDX_W-1:0] dr_binv_idx;
  input [ADDR_W-1:0] dr_binv_addr;
  input dr_binv_data;

  // snoop sender
  input sn_cnt_valid;
  input [TT_IDX_W-1:0] sn_cnt_idx;
  input [ACK_W-1:0] sn_cnt_acks;

  // response intake
  output [TT_ENTRIES*ADDR_W-1:0] tt_addr_all;
  output [TT_ENTRIES*NODE_W-1:0] tt_src_all;
  output [TT_ENTRIES-1:0] tt_live;
  output [TT_ENTRIES-1:0] tt_exp_ack;
  output [TT_ENTRIES-1:0] tt_exp_data;
  output [TT_ENTRIES-1:0] tt_exp_cack;
  output [TT_ENTRIES-1:0] tt_exp_wbd;
  output [TT_ENTRIES-1:0] tt_wbd_keep;
  output [TT_ENTRIES-1:0] tt_binv;
  input ri_ev_valid;
  input [TT_IDX_W-1:0] ri_ev_idx;
  input [RI_EV_W-1:0] ri_ev_kind;
  input ri_ev_data;

  // memory interface
  output [TT_ENTRIES-1:0] tt_need_rd;
  output [TT_ENTRIES-1:0] tt_need_wr;
  input mi_rd_take_valid;
  input [TT_IDX_W-1:0] mi_rd_take_idx;
  input mi_rd_done_valid;
  input [TT_IDX_W-1:0] mi_rd_done_idx;
  input mi_wr_take_valid;
  input [TT_IDX_W-1:0] mi_wr_take_idx;
  input mi_wr_done_valid;
  input [TT_IDX_W-1:0] mi_wr_done_idx;

  // response sender
  output tt_rsp_valid;
  output [TT_IDX_W-1:0] tt_rsp_idx;
  output [OP_W-1:0] tt_rsp_op;
  output [NODE_W-1:0] tt_rsp_dst;
  output [ADDR_W-1:0] tt_rsp_addr;
  input ro_take;
  input ro_sent_valid;
  input [TT_IDX_W-1:0] ro_sent_idx;

  // status
  output [TT_CNT_W-1:0] tt_used;
  output [TT_CNT_W-1:0] tt_binv_used;

  // entry state
  wire [TT_ENTRIES-1:0] tt_free_vec;
  wire [TT_ENTRIES-1:0] tt_new_vec;
  wire [TT_ENTRIES-1:0] tt_wait_vec;
  wire [TT_ENTRIES-1:0] tt_ready_vec;
  wire [TT_ENTRIES-1:0] tt_active_vec;
  wire [TT_ENTRIES-1:0] tt_binv_vec;
  wire [TT_ENTRIES-1:0] tt_done_vec;
  wire [TT_ENTRIES-1:0] tt_hold_vec;
  wire [TT_ENTRIES-1:0] tt_hold_release_vec;
  wire [TT_ENTRIES-1:0] tt_set_release_vec;
  wire [TT_ENTRIES-1:0] tt_rsp_ready_vec;
  wire [TT_ENTRIES*OP_W-1:0] tt_op_all;
  wire [TT_ENTRIES*OP_W-1:0] tt_rsp_op_all;

  // only the checker reads these
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TT_ENTRIES-1:0] tt_pipe_vec;
  wire [TT_ENTRIES-1:0] tt_error_vec;
  wire [TT_ENTRIES*WAIT_W-1:0] tt_wait_kind_all;
  wire [TT_ENTRIES*TT_IDX_W-1:0] tt_wait_rec_all;
  wire [TT_ENTRIES*ACK_W-1:0] tt_acks_all;
  /* verilator lint_on UNUSEDSIGNAL */

  // order and line checks
  wire [TT_ENTRIES*TT_ENTRIES-1:0] tt_older;
  wire [TT_ENTRIES-1:0] tt_ready_pick;
  wire [TT_ENTRIES-1:0] tt_new_pick;
  wire [TT_ENTRIES-1:0] tt_rsp_pick;
  wire [TT_ENTRIES-1:0] tt_blocked_vec;
  wire [TT_ENTRIES*TT_IDX_W-1:0] tt_blocker_all;
  wire [TT_ENTRIES-1:0] tt_blocker_release;

  reg tt_room_q;
  reg [TT_CNT_W-1:0] tt_used_q;
  reg [TT_CNT_W-1:0] tt_binv_used_q;

  reg [TT_ENTRIES-1:0] tt_free_low;
  reg [TT_IDX_W-1:0] tt_free_idx_r;
  reg [TT_IDX_W-1:0] tt_cand_idx_r;
  reg [OP_W-1:0] tt_cand_op_r;
  reg [NODE_W-1:0] tt_cand_src_r;
  reg [ADDR_W-1:0] tt_cand_addr_r;
  reg [TT_IDX_W-1:0] tt_rsp_idx_r;
  reg [OP_W-1:0] tt_rsp_op_r;
  reg [NODE_W-1:0] tt_rsp_dst_r;
  reg [ADDR_W-1:0] tt_rsp_addr_r;
  reg [TT_CNT_W-1:0] tt_req_left;
  reg [TT_CNT_W-1:0] tt_used_next;
  reg [TT_CNT_W-1:0] tt_binv_used_next;
  integer entry;

  // free entry, lowest index first
  always @(*) begin
    tt_free_low   = tt_free_vec & (~tt_free_vec + ONE);
    tt_free_idx_r = {TT_IDX_W{1'b0}};
    for (entry = 0; entry < TT_ENTRIES; entry = entry + 1) begin
      tt_free_idx_r = tt_free_idx_r | ({TT_IDX_W{tt_free_low[entry]}} & entry[TT_IDX_W-1:0]);
    end
  end

  assign tt_free_valid = |tt_free_vec;
  assign tt_free_idx   = tt_free_idx_r;

  // allocation: a request from the intake, or a back-invalidation from D4
  wire tt_alloc_take = iq_valid & tt_alloc_ready;
  wire [TT_ENTRIES-1:0] tt_req_vec = tt_free_low & {TT_ENTRIES{tt_alloc_take}};
  wire [TT_ENTRIES-1:0] tt_binv_new_vec = (ONE << dr_binv_idx) & {TT_ENTRIES{dr_binv_valid}};
  wire [TT_ENTRIES-1:0] tt_alloc_vec = tt_req_vec | tt_binv_new_vec;
  wire [ADDR_W-1:0] tt_alloc_addr = dr_binv_valid ? dr_binv_addr : iq_addr;
  wire [NODE_W-1:0] tt_alloc_src = iq_src & {NODE_W{~dr_binv_valid}};
  wire [OP_W-1:0] tt_alloc_op = iq_op & {OP_W{~dr_binv_valid}};

  // requests stay in the intake queue until the init walk ends
  assign tt_alloc_ready = dr_init_done & tt_free_valid & tt_room_q & ~dr_binv_valid;

  // The request count is counted from flops without this cycle's allocation, which only picks
  // one of two precomputed limits, because dr_binv_valid arrives late in the cycle.
  always @(*) begin
    tt_req_left = {TT_CNT_W{1'b0}};
    tt_used_next = {TT_CNT_W{1'b0}};
    tt_binv_used_next = {TT_CNT_W{1'b0}};
    for (entry = 0; entry < TT_ENTRIES; entry = entry + 1) begin
      tt_req_left = tt_req_left +
          {{(TT_CNT_W - 1) {1'b0}}, ~tt_free_vec[entry] & ~tt_binv_vec[entry] & ~tt_done_vec[entry]};
      tt_used_next = tt_used_next + {{(TT_CNT_W - 1) {1'b0}}, ~tt_free_vec[entry]};
      tt_binv_used_next = tt_binv_used_next +
          {{(TT_CNT_W - 1) {1'b0}}, ~tt_free_vec[entry] & tt_binv_vec[entry]};
    end
  end

  wire tt_room_same = tt_req_left < TT_REQ_MAX[TT_CNT_W-1:0];
  // a limit of one request (TT_ENTRIES of 2) makes this compare constant
  /* verilator lint_off UNSIGNED */
  wire tt_room_less = tt_req_left < TT_REQ_MAX[TT_CNT_W-1:0] - {{(TT_CNT_W - 1) {1'b0}}, 1'b1};
  /* verilator lint_on UNSIGNED */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tt_room_q <= 1'b1;
      tt_used_q <= {TT_CNT_W{1'b0}};
      tt_binv_used_q <= {TT_CNT_W{1'b0}};
    end else begin
      tt_room_q <= tt_alloc_take ? tt_room_less : tt_room_same;
      tt_used_q <= tt_used_next;
      tt_binv_used_q <= tt_binv_used_next;
    end
  end

  assign tt_used = tt_used_q;
  assign tt_binv_used = tt_binv_used_q;

  // Single-flit responses go ahead of line grants. They free their entries at once, while a grant
  // holds its entry until its COMP_ACK, so the table turns over faster when the send side is full.
  wire [TT_ENTRIES-1:0] tt_rsp_short_vec;
  wire [TT_ENTRIES-1:0] tt_rsp_order_vec;

  genvar short;
  generate
    for (short = 0; short < TT_ENTRIES; short = short + 1) begin : g_rsp_short
      assign tt_rsp_short_vec[short] = tt_rsp_ready_vec[short] &
          (tt_rsp_op_all[short*OP_W+:OP_W] != RSP_DATA_S) &
          (tt_rsp_op_all[short*OP_W+:OP_W] != RSP_DATA_E);
    end
  endgenerate

  assign tt_rsp_order_vec = (|tt_rsp_short_vec) ? tt_rsp_short_vec : tt_rsp_ready_vec;

  // age order and oldest picks
  bn_home_tt_age #(
      .TT_ENTRIES(TT_ENTRIES)
  ) u_age (
      .clk          (clk),
      .rst_n        (rst_n),
      .tt_alloc_vec (tt_alloc_vec),
      .tt_ready_vec (tt_ready_vec),
      .tt_new_vec   (tt_new_vec),
      .tt_rsp_vec   (tt_rsp_order_vec),
      .tt_older     (tt_older),
      .tt_ready_pick(tt_ready_pick),
      .tt_new_pick  (tt_new_pick),
      .tt_rsp_pick  (tt_rsp_pick)
  );

  // line check
  bn_home_tt_line #(
      .SET_W     (SET_W),
      .TT_ENTRIES(TT_ENTRIES)
  ) u_line (
      .clk                (clk),
      .rst_n              (rst_n),
      .tt_alloc_vec       (tt_alloc_vec),
      .tt_alloc_addr      (tt_alloc_addr),
      .tt_addr_all        (tt_addr_all),
      .tt_older           (tt_older),
      .tt_active_vec      (tt_active_vec),
      .tt_waiting_vec     (tt_wait_vec | tt_ready_vec),
      .tt_release_vec     (tt_done_vec),
      .tt_hold_release_vec(tt_hold_release_vec),
      .tt_blocked         (tt_blocked_vec),
      .tt_blocker_all     (tt_blocker_all),
      .tt_blocker_release (tt_blocker_release),
      .tt_set_release     (tt_set_release_vec)
  );

  // D0 candidate: the oldest READY entry, else the oldest NEW one
  wire tt_ready_any = |tt_ready_vec;
  wire [TT_ENTRIES-1:0] tt_cand_pick = tt_ready_any ? tt_ready_pick : tt_new_pick;

  always @(*) begin
    tt_cand_idx_r  = {TT_IDX_W{1'b0}};
    tt_cand_op_r   = {OP_W{1'b0}};
    tt_cand_src_r  = {NODE_W{1'b0}};
    tt_cand_addr_r = {ADDR_W{1'b0}};
    for (entry = 0; entry < TT_ENTRIES; entry = entry + 1) begin
      tt_cand_idx_r = tt_cand_idx_r | ({TT_IDX_W{tt_cand_pick[entry]}} & entry[TT_IDX_W-1:0]);
      tt_cand_op_r = tt_cand_op_r | ({OP_W{tt_cand_pick[entry]}} & tt_op_all[entry*OP_W+:OP_W]);
      tt_cand_src_r = tt_cand_src_r |
          ({NODE_W{tt_cand_pick[entry]}} & tt_src_all[entry*NODE_W+:NODE_W]);
      tt_cand_addr_r = tt_cand_addr_r |
          ({ADDR_W{tt_cand_pick[entry]}} & tt_addr_all[entry*ADDR_W+:ADDR_W]);
    end
  end

  assign tt_cand_valid = tt_ready_any | (|tt_new_vec);
  assign tt_cand_idx = tt_cand_idx_r;
  assign tt_cand_op = tt_cand_op_r;
  assign tt_cand_src = tt_cand_src_r;
  assign tt_cand_addr = tt_cand_addr_r;
  assign tt_cand_blocked = |(tt_cand_pick & tt_blocked_vec);
  assign tt_cand_set_busy = |(tt_cand_pick & dr_set_busy);

  // response offer: the oldest ready response
  always @(*) begin
    tt_rsp_idx_r  = {TT_IDX_W{1'b0}};
    tt_rsp_op_r   = {OP_W{1'b0}};
    tt_rsp_dst_r  = {NODE_W{1'b0}};
    tt_rsp_addr_r = {ADDR_W{1'b0}};
    for (entry = 0; entry < TT_ENTRIES; entry = entry + 1) begin
      tt_rsp_idx_r = tt_rsp_idx_r | ({TT_IDX_W{tt_rsp_pick[entry]}} & entry[TT_IDX_W-1:0]);
      tt_rsp_op_r = tt_rsp_op_r | ({OP_W{tt_rsp_pick[entry]}} & tt_rsp_op_all[entry*OP_W+:OP_W]);
      tt_rsp_dst_r = tt_rsp_dst_r |
          ({NODE_W{tt_rsp_pick[entry]}} & tt_src_all[entry*NODE_W+:NODE_W]);
      tt_rsp_addr_r = tt_rsp_addr_r |
          ({ADDR_W{tt_rsp_pick[entry]}} & tt_addr_all[entry*ADDR_W+:ADDR_W]);
    end
  end

  assign tt_rsp_valid = |tt_rsp_ready_vec;
  assign tt_rsp_idx = tt_rsp_idx_r;
  assign tt_rsp_op = tt_rsp_op_r;
  assign tt_rsp_dst = tt_rsp_dst_r;
  assign tt_rsp_addr = tt_rsp_addr_r;

  // events by entry
  wire [TT_ENTRIES-1:0] tt_go_vec = tt_cand_pick & {TT_ENTRIES{dr_d0_go}};
  wire [TT_ENTRIES-1:0] tt_line_wait_vec = tt_cand_pick & {TT_ENTRIES{dr_d0_wait}};
  wire [TT_ENTRIES-1:0] tt_d4_vec = (ONE << dr_d4_idx) & {TT_ENTRIES{dr_d4_valid}};
  wire [TT_ENTRIES-1:0] tt_load_vec = (ONE << sn_cnt_idx) & {TT_ENTRIES{sn_cnt_valid}};
  wire [TT_ENTRIES-1:0] tt_ev_vec = (ONE << ri_ev_idx) & {TT_ENTRIES{ri_ev_valid}};
  wire [TT_ENTRIES-1:0] tt_rd_take_vec = (ONE << mi_rd_take_idx) & {TT_ENTRIES{mi_rd_take_valid}};
  wire [TT_ENTRIES-1:0] tt_rd_done_vec = (ONE << mi_rd_done_idx) & {TT_ENTRIES{mi_rd_done_valid}};
  wire [TT_ENTRIES-1:0] tt_wr_take_vec = (ONE << mi_wr_take_idx) & {TT_ENTRIES{mi_wr_take_valid}};
  wire [TT_ENTRIES-1:0] tt_wr_done_vec = (ONE << mi_wr_done_idx) & {TT_ENTRIES{mi_wr_done_valid}};
  wire [TT_ENTRIES-1:0] tt_take_vec = tt_rsp_pick & {TT_ENTRIES{ro_take}};
  wire [TT_ENTRIES-1:0] tt_sent_vec = (ONE << ro_sent_idx) & {TT_ENTRIES{ro_sent_valid}};

  wire tt_ev_ack = ri_ev_kind == RI_EV_ACK;
  wire tt_ev_cack = ri_ev_kind == RI_EV_COMP_ACK;
  wire tt_ev_wbd = ri_ev_kind == RI_EV_WB_DATA;

  // A way wait whose record no longer holds a way (released now, or freed and reused since D3)
  // ends at once.
  wire tt_way_release = ~|(tt_hold_vec & (ONE << dr_d4_wait_rec));
  wire tt_any_release = |tt_done_vec;

  // entries
  genvar index;
  generate
    for (index = 0; index < TT_ENTRIES; index = index + 1) begin : g_entry
      bn_home_tt_entry #(
          .WAY_W     (WAY_W),
          .TT_ENTRIES(TT_ENTRIES)
      ) u_entry (
          .clk            (clk),
          .rst_n          (rst_n),
          .tt_alloc_req   (tt_req_vec[index]),
          .tt_alloc_bad   (iq_bad),
          .tt_alloc_binv  (tt_binv_new_vec[index]),
          .tt_alloc_op    (tt_alloc_op),
          .tt_alloc_src   (tt_alloc_src),
          .tt_alloc_addr  (tt_alloc_addr),
          .dr_binv_data   (dr_binv_data),
          .tt_go          (tt_go_vec[index]),
          .tt_line_wait   (tt_line_wait_vec[index]),
          .tt_line_rec    (tt_blocker_all[index*TT_IDX_W+:TT_IDX_W]),
          .tt_line_release(tt_blocker_release[index]),
          .tt_d4          (tt_d4_vec[index]),
          .dr_d4_wait     (dr_d4_wait),
          .dr_d4_wait_kind(dr_d4_wait_kind),
          .dr_d4_wait_rec (dr_d4_wait_rec),
          .tt_way_release (tt_way_release),
          .tt_set_release (tt_set_release_vec[index]),
          .dr_d4_err      (dr_d4_err),
          .dr_d4_way      (dr_d4_way),
          .dr_d4_hold_way (dr_d4_hold_way),
          .dr_d4_snp      (dr_d4_snp),
          .dr_d4_snp_data (dr_d4_snp_data),
          .dr_d4_rd       (dr_d4_rd),
          .dr_d4_rd_clean (dr_d4_rd_clean),
          .dr_d4_rsp      (dr_d4_rsp),
          .dr_d4_rsp_op   (dr_d4_rsp_op),
          .dr_d4_wb       (dr_d4_wb),
          .dr_d4_wb_keep  (dr_d4_wb_keep),
          .tt_release_all (tt_done_vec),
          .tt_any_release (tt_any_release),
          .tt_any_free    (tt_free_valid),
          .tt_cnt_load    (tt_load_vec[index]),
          .sn_cnt_acks    (sn_cnt_acks),
          .tt_ev_ack      (tt_ev_vec[index] & tt_ev_ack),
          .tt_ev_cack     (tt_ev_vec[index] & tt_ev_cack),
          .tt_ev_wbd      (tt_ev_vec[index] & tt_ev_wbd),
          .ri_ev_data     (ri_ev_data),
          .tt_rd_take     (tt_rd_take_vec[index]),
          .tt_rd_done     (tt_rd_done_vec[index]),
          .tt_wr_take     (tt_wr_take_vec[index]),
          .tt_wr_done     (tt_wr_done_vec[index]),
          .tt_rsp_take    (tt_take_vec[index]),
          .tt_rsp_sent    (tt_sent_vec[index]),
          .tt_free        (tt_free_vec[index]),
          .tt_new         (tt_new_vec[index]),
          .tt_wait        (tt_wait_vec[index]),
          .tt_ready       (tt_ready_vec[index]),
          .tt_pipe        (tt_pipe_vec[index]),
          .tt_active      (tt_active_vec[index]),
          .tt_error       (tt_error_vec[index]),
          .tt_binv        (tt_binv_vec[index]),
          .tt_op          (tt_op_all[index*OP_W+:OP_W]),
          .tt_src         (tt_src_all[index*NODE_W+:NODE_W]),
          .tt_addr        (tt_addr_all[index*ADDR_W+:ADDR_W]),
          .tt_wait_kind   (tt_wait_kind_all[index*WAIT_W+:WAIT_W]),
          .tt_wait_rec    (tt_wait_rec_all[index*TT_IDX_W+:TT_IDX_W]),
          .tt_acks        (tt_acks_all[index*ACK_W+:ACK_W]),
          .tt_done        (tt_done_vec[index]),
          .tt_hold        (tt_hold_vec[index]),
          .tt_hold_release(tt_hold_release_vec[index]),
          .tt_way         (tt_way_all[index*WAY_W+:WAY_W]),
          .tt_need_rd     (tt_need_rd[index]),
          .tt_need_wr     (tt_need_wr[index]),
          .tt_rsp_ready   (tt_rsp_ready_vec[index]),
          .tt_rsp_op      (tt_rsp_op_all[index*OP_W+:OP_W]),
          .tt_exp_ack     (tt_exp_ack[index]),
          .tt_exp_data    (tt_exp_data[index]),
          .tt_exp_cack    (tt_exp_cack[index]),
          .tt_exp_wbd     (tt_exp_wbd[index]),
          .tt_wbd_keep    (tt_wbd_keep[index])
      );

      assign tt_set_all[index*SET_W+:SET_W] = tt_addr_all[index*ADDR_W+:SET_W];
    end
  endgenerate

  // exported vectors
  assign tt_live = ~tt_free_vec & ~tt_done_vec;
  assign tt_way_hold = tt_hold_vec;
  assign tt_binv = tt_binv_vec;

endmodule
