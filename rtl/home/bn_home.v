module bn_home (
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
    req_rx_valid,
    req_rx_ready,
    req_rx_src,
    req_rx_tag,
    req_rx_addr,
    snp_tx_valid,
    snp_tx_ready,
    snp_tx_mask,
    snp_tx_tag,
    snp_tx_addr,
    rsp_tx_valid,
    rsp_tx_ready,
    rsp_tx_dst,
    rsp_tx_tag,
    rsp_tx_addr,
    rsp_tx_line,
    rsp_tx_data,
    rsp_rx_valid,
    rsp_rx_ready,
    rsp_rx_src,
    rsp_rx_tag,
    rsp_rx_addr,
    rsp_rx_line,
    rsp_rx_data,
    mem_rd_req_valid,
    mem_rd_req_ready,
    mem_rd_req_addr,
    mem_rd_req_id,
    mem_rd_rsp_valid,
    mem_rd_rsp_ready,
    mem_rd_rsp_id,
    mem_rd_rsp_data,
    mem_wr_req_valid,
    mem_wr_req_ready,
    mem_wr_req_addr,
    mem_wr_req_id,
    mem_wr_req_data,
    mem_wr_rsp_valid,
    mem_wr_rsp_ready,
    mem_wr_rsp_id
);

  parameter SETS = 256;
  parameter WAYS = 8;
  parameter MAX_OUT = 2;
  parameter TT_ENTRIES = 32;
  parameter TT_BINV_KEEP = 8;

  `include "bn_defs.vh"
  `include "bn_home_defs.vh"
  `include "bn_home_regs.vh"

  localparam SET_W = $clog2(SETS);
  localparam WAY_W = $clog2(WAYS);
  localparam IQ_DEPTH = MASK_W * MAX_OUT;
  localparam IQ_CNT_W = $clog2(IQ_DEPTH) + 1;
  localparam TT_CNT_W = $clog2(TT_ENTRIES) + 1;

  input clk;
  input rst_n;

  // APB slave
  input psel;
  input penable;
  input pwrite;
  input [APB_ADDR_W-1:0] paddr;
  input [APB_DATA_W-1:0] pwdata;
  output [APB_DATA_W-1:0] prdata;
  output pready;
  output pslverr;

  // agent ports of the home's node
  input req_rx_valid;
  output req_rx_ready;
  input [NODE_W-1:0] req_rx_src;
  input [TAG_W-1:0] req_rx_tag;
  input [ADDR_W-1:0] req_rx_addr;
  output snp_tx_valid;
  input snp_tx_ready;
  output [MASK_W-1:0] snp_tx_mask;
  output [TAG_W-1:0] snp_tx_tag;
  output [ADDR_W-1:0] snp_tx_addr;
  output rsp_tx_valid;
  input rsp_tx_ready;
  output [NODE_W-1:0] rsp_tx_dst;
  output [TAG_W-1:0] rsp_tx_tag;
  output [ADDR_W-1:0] rsp_tx_addr;
  output rsp_tx_line;
  output [LINE_W-1:0] rsp_tx_data;
  input rsp_rx_valid;
  output rsp_rx_ready;
  input [NODE_W-1:0] rsp_rx_src;
  input [TAG_W-1:0] rsp_rx_tag;
  input [ADDR_W-1:0] rsp_rx_addr;
  input rsp_rx_line;
  input [LINE_W-1:0] rsp_rx_data;

  // memory
  output mem_rd_req_valid;
  input mem_rd_req_ready;
  output [ADDR_W-1:0] mem_rd_req_addr;
  output [TT_IDX_W-1:0] mem_rd_req_id;
  input mem_rd_rsp_valid;
  output mem_rd_rsp_ready;
  input [TT_IDX_W-1:0] mem_rd_rsp_id;
  input [LINE_W-1:0] mem_rd_rsp_data;
  output mem_wr_req_valid;
  input mem_wr_req_ready;
  output [ADDR_W-1:0] mem_wr_req_addr;
  output [TT_IDX_W-1:0] mem_wr_req_id;
  output [LINE_W-1:0] mem_wr_req_data;
  input mem_wr_rsp_valid;
  output mem_wr_rsp_ready;
  input [TT_IDX_W-1:0] mem_wr_rsp_id;

  wire rs_rst_n;
  wire rs_run;

  // registers
  wire [SLICE_W-1:0] rg_slice_mask;
  wire [SLICE_W-1:0] rg_slice_id;

  // intake queue
  wire iq_valid;
  wire [NODE_W-1:0] iq_src;
  wire [OP_W-1:0] iq_op;
  wire [ADDR_W-1:0] iq_addr;
  wire iq_bad;
  wire [IQ_CNT_W-1:0] iq_count;
  wire iq_acc_valid;
  wire [OP_W-1:0] iq_acc_op;
  wire iq_err_valid;
  wire [HERR_W-1:0] iq_err_kind;
  wire [NODE_W-1:0] iq_err_src;
  wire [OP_W-1:0] iq_err_op;
  wire [ADDR_W-1:0] iq_err_addr;

  // transaction table
  wire tt_alloc_ready;
  wire tt_cand_valid;
  wire [TT_IDX_W-1:0] tt_cand_idx;
  wire [OP_W-1:0] tt_cand_op;
  wire [NODE_W-1:0] tt_cand_src;
  wire [ADDR_W-1:0] tt_cand_addr;
  wire tt_cand_blocked;
  wire tt_cand_set_busy;
  wire [TT_ENTRIES-1:0] tt_way_hold;
  wire [TT_ENTRIES*SET_W-1:0] tt_set_all;
  wire [TT_ENTRIES*WAY_W-1:0] tt_way_all;
  wire tt_free_valid;
  wire [TT_IDX_W-1:0] tt_free_idx;
  wire [TT_ENTRIES*ADDR_W-1:0] tt_addr_all;
  wire [TT_ENTRIES*NODE_W-1:0] tt_src_all;
  wire [TT_ENTRIES-1:0] tt_live;
  wire [TT_ENTRIES-1:0] tt_exp_ack;
  wire [TT_ENTRIES-1:0] tt_exp_data;
  wire [TT_ENTRIES-1:0] tt_exp_cack;
  wire [TT_ENTRIES-1:0] tt_exp_wbd;
  wire [TT_ENTRIES-1:0] tt_wbd_keep;
  wire [TT_ENTRIES-1:0] tt_binv;
  wire [TT_ENTRIES-1:0] tt_need_rd;
  wire [TT_ENTRIES-1:0] tt_need_wr;
  wire tt_rsp_valid;
  wire [TT_IDX_W-1:0] tt_rsp_idx;
  wire [OP_W-1:0] tt_rsp_op;
  wire [NODE_W-1:0] tt_rsp_dst;
  wire [ADDR_W-1:0] tt_rsp_addr;
  wire [TT_CNT_W-1:0] tt_used;
  wire [TT_CNT_W-1:0] tt_binv_used;

  // directory pipeline
  wire dr_d0_go;
  wire dr_d0_wait;
  wire [TT_ENTRIES-1:0] dr_set_busy;
  wire dr_d4_valid;
  wire [TT_IDX_W-1:0] dr_d4_idx;
  wire dr_d4_wait;
  wire [WAIT_W-1:0] dr_d4_wait_kind;
  wire [TT_IDX_W-1:0] dr_d4_wait_rec;
  wire dr_d4_err;
  wire [WAY_W-1:0] dr_d4_way;
  wire dr_d4_hold_way;
  wire dr_d4_snp;
  wire dr_d4_snp_data;
  wire dr_d4_rd;
  wire dr_d4_rd_clean;
  wire dr_d4_rsp;
  wire [OP_W-1:0] dr_d4_rsp_op;
  wire dr_d4_wb;
  wire dr_d4_wb_keep;
  wire dr_binv_valid;
  wire [TT_IDX_W-1:0] dr_binv_idx;
  wire [ADDR_W-1:0] dr_binv_addr;
  wire dr_binv_data;
  wire dr_snp_valid;
  wire [TT_IDX_W-1:0] dr_snp_idx;
  wire [OP_W-1:0] dr_snp_op;
  wire [MASK_W-1:0] dr_snp_mask;
  wire [ADDR_W-1:0] dr_snp_addr;
  wire dr_sf_en;
  wire [WAYS-1:0] dr_sf_we;
  wire [SET_W-1:0] dr_sf_addr;
  wire [DIR_RAM_W-1:0] dr_sf_wdata;
  wire dr_init_done;
  wire dr_retry_line;
  wire dr_retry_res;
  wire dr_err_valid;
  wire [NODE_W-1:0] dr_err_src;
  wire [OP_W-1:0] dr_err_op;
  wire [ADDR_W-1:0] dr_err_addr;

  // snoop filter arrays
  wire [WAYS*DIR_RAM_W-1:0] sf_rdata;

  // snoop sender
  wire sn_cnt_valid;
  wire [TT_IDX_W-1:0] sn_cnt_idx;
  wire [ACK_W-1:0] sn_cnt_acks;
  wire sn_sent;
  wire [ACK_W-1:0] sn_targets;

  // response intake
  wire ri_ev_valid;
  wire [TT_IDX_W-1:0] ri_ev_idx;
  wire [RI_EV_W-1:0] ri_ev_kind;
  wire ri_ev_data;
  wire ri_lb_claim;
  wire ri_lb_we;
  wire [TT_IDX_W-1:0] ri_lb_idx;
  wire [LINE_W-1:0] ri_lb_data;
  wire ri_err_valid;
  wire [HERR_W-1:0] ri_err_kind;
  wire [NODE_W-1:0] ri_err_src;
  wire [OP_W-1:0] ri_err_op;
  wire [ADDR_W-1:0] ri_err_addr;

  // response sender
  wire ro_take;
  wire ro_sent_valid;
  wire [TT_IDX_W-1:0] ro_sent_idx;
  wire ro_lb_re;
  wire [TT_IDX_W-1:0] ro_lb_idx;

  // line buffer
  wire lb_mi_wready;
  wire lb_ro_gnt;
  wire lb_mi_rgnt;
  wire [LINE_W-1:0] lb_rdata;

  // memory interface
  wire mi_rd_take_valid;
  wire [TT_IDX_W-1:0] mi_rd_take_idx;
  wire mi_rd_done_valid;
  wire [TT_IDX_W-1:0] mi_rd_done_idx;
  wire mi_wr_take_valid;
  wire [TT_IDX_W-1:0] mi_wr_take_idx;
  wire mi_wr_done_valid;
  wire [TT_IDX_W-1:0] mi_wr_done_idx;
  wire mi_lb_we;
  wire [TT_IDX_W-1:0] mi_lb_widx;
  wire [LINE_W-1:0] mi_lb_wdata;
  wire mi_lb_re;
  wire [TT_IDX_W-1:0] mi_lb_ridx;
  wire mi_rd_issued;
  wire mi_wr_issued;

  bn_reset_sync u_reset_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .rs_rst_n(rs_rst_n),
      .rs_run  (rs_run)
  );

  bn_home_intake #(
      .MAX_OUT(MAX_OUT),
      .SET_W  (SET_W)
  ) u_intake (
      .clk           (clk),
      .rst_n         (rs_rst_n),
      .run           (rs_run),
      .req_rx_valid  (req_rx_valid),
      .req_rx_ready  (req_rx_ready),
      .req_rx_src    (req_rx_src),
      .req_rx_tag    (req_rx_tag),
      .req_rx_addr   (req_rx_addr),
      .rg_slice_mask (rg_slice_mask),
      .rg_slice_id   (rg_slice_id),
      .tt_alloc_ready(tt_alloc_ready),
      .iq_valid      (iq_valid),
      .iq_src        (iq_src),
      .iq_op         (iq_op),
      .iq_addr       (iq_addr),
      .iq_bad        (iq_bad),
      .iq_count      (iq_count),
      .iq_acc_valid  (iq_acc_valid),
      .iq_acc_op     (iq_acc_op),
      .iq_err_valid  (iq_err_valid),
      .iq_err_kind   (iq_err_kind),
      .iq_err_src    (iq_err_src),
      .iq_err_op     (iq_err_op),
      .iq_err_addr   (iq_err_addr)
  );

  bn_home_tt #(
      .SET_W       (SET_W),
      .WAY_W       (WAY_W),
      .TT_ENTRIES  (TT_ENTRIES),
      .TT_BINV_KEEP(TT_BINV_KEEP)
  ) u_tt (
      .clk             (clk),
      .rst_n           (rs_rst_n),
      .iq_valid        (iq_valid),
      .iq_src          (iq_src),
      .iq_op           (iq_op),
      .iq_addr         (iq_addr),
      .iq_bad          (iq_bad),
      .dr_init_done    (dr_init_done),
      .tt_alloc_ready  (tt_alloc_ready),
      .tt_cand_valid   (tt_cand_valid),
      .tt_cand_idx     (tt_cand_idx),
      .tt_cand_op      (tt_cand_op),
      .tt_cand_src     (tt_cand_src),
      .tt_cand_addr    (tt_cand_addr),
      .tt_cand_blocked (tt_cand_blocked),
      .tt_cand_set_busy(tt_cand_set_busy),
      .dr_d0_go        (dr_d0_go),
      .dr_d0_wait      (dr_d0_wait),
      .dr_set_busy     (dr_set_busy),
      .tt_way_hold     (tt_way_hold),
      .tt_set_all      (tt_set_all),
      .tt_way_all      (tt_way_all),
      .tt_free_valid   (tt_free_valid),
      .tt_free_idx     (tt_free_idx),
      .dr_d4_valid     (dr_d4_valid),
      .dr_d4_idx       (dr_d4_idx),
      .dr_d4_wait      (dr_d4_wait),
      .dr_d4_wait_kind (dr_d4_wait_kind),
      .dr_d4_wait_rec  (dr_d4_wait_rec),
      .dr_d4_err       (dr_d4_err),
      .dr_d4_way       (dr_d4_way),
      .dr_d4_hold_way  (dr_d4_hold_way),
      .dr_d4_snp       (dr_d4_snp),
      .dr_d4_snp_data  (dr_d4_snp_data),
      .dr_d4_rd        (dr_d4_rd),
      .dr_d4_rd_clean  (dr_d4_rd_clean),
      .dr_d4_rsp       (dr_d4_rsp),
      .dr_d4_rsp_op    (dr_d4_rsp_op),
      .dr_d4_wb        (dr_d4_wb),
      .dr_d4_wb_keep   (dr_d4_wb_keep),
      .dr_binv_valid   (dr_binv_valid),
      .dr_binv_idx     (dr_binv_idx),
      .dr_binv_addr    (dr_binv_addr),
      .dr_binv_data    (dr_binv_data),
      .sn_cnt_valid    (sn_cnt_valid),
      .sn_cnt_idx      (sn_cnt_idx),
      .sn_cnt_acks     (sn_cnt_acks),
      .tt_addr_all     (tt_addr_all),
      .tt_src_all      (tt_src_all),
      .tt_live         (tt_live),
      .tt_exp_ack      (tt_exp_ack),
      .tt_exp_data     (tt_exp_data),
      .tt_exp_cack     (tt_exp_cack),
      .tt_exp_wbd      (tt_exp_wbd),
      .tt_wbd_keep     (tt_wbd_keep),
      .tt_binv         (tt_binv),
      .ri_ev_valid     (ri_ev_valid),
      .ri_ev_idx       (ri_ev_idx),
      .ri_ev_kind      (ri_ev_kind),
      .ri_ev_data      (ri_ev_data),
      .tt_need_rd      (tt_need_rd),
      .tt_need_wr      (tt_need_wr),
      .mi_rd_take_valid(mi_rd_take_valid),
      .mi_rd_take_idx  (mi_rd_take_idx),
      .mi_rd_done_valid(mi_rd_done_valid),
      .mi_rd_done_idx  (mi_rd_done_idx),
      .mi_wr_take_valid(mi_wr_take_valid),
      .mi_wr_take_idx  (mi_wr_take_idx),
      .mi_wr_done_valid(mi_wr_done_valid),
      .mi_wr_done_idx  (mi_wr_done_idx),
      .tt_rsp_valid    (tt_rsp_valid),
      .tt_rsp_idx      (tt_rsp_idx),
      .tt_rsp_op       (tt_rsp_op),
      .tt_rsp_dst      (tt_rsp_dst),
      .tt_rsp_addr     (tt_rsp_addr),
      .ro_take         (ro_take),
      .ro_sent_valid   (ro_sent_valid),
      .ro_sent_idx     (ro_sent_idx),
      .tt_used         (tt_used),
      .tt_binv_used    (tt_binv_used)
  );

  bn_home_dir #(
      .SETS      (SETS),
      .WAYS      (WAYS),
      .TT_ENTRIES(TT_ENTRIES)
  ) u_dir (
      .clk             (clk),
      .rst_n           (rs_rst_n),
      .tt_cand_valid   (tt_cand_valid),
      .tt_cand_idx     (tt_cand_idx),
      .tt_cand_op      (tt_cand_op),
      .tt_cand_src     (tt_cand_src),
      .tt_cand_addr    (tt_cand_addr),
      .tt_cand_blocked (tt_cand_blocked),
      .tt_cand_set_busy(tt_cand_set_busy),
      .dr_d0_go        (dr_d0_go),
      .dr_d0_wait      (dr_d0_wait),
      .dr_set_busy     (dr_set_busy),
      .tt_way_hold     (tt_way_hold),
      .tt_set_all      (tt_set_all),
      .tt_way_all      (tt_way_all),
      .tt_free_valid   (tt_free_valid),
      .tt_free_idx     (tt_free_idx),
      .dr_d4_valid     (dr_d4_valid),
      .dr_d4_idx       (dr_d4_idx),
      .dr_d4_wait      (dr_d4_wait),
      .dr_d4_wait_kind (dr_d4_wait_kind),
      .dr_d4_wait_rec  (dr_d4_wait_rec),
      .dr_d4_err       (dr_d4_err),
      .dr_d4_way       (dr_d4_way),
      .dr_d4_hold_way  (dr_d4_hold_way),
      .dr_d4_snp       (dr_d4_snp),
      .dr_d4_snp_data  (dr_d4_snp_data),
      .dr_d4_rd        (dr_d4_rd),
      .dr_d4_rd_clean  (dr_d4_rd_clean),
      .dr_d4_rsp       (dr_d4_rsp),
      .dr_d4_rsp_op    (dr_d4_rsp_op),
      .dr_d4_wb        (dr_d4_wb),
      .dr_d4_wb_keep   (dr_d4_wb_keep),
      .dr_binv_valid   (dr_binv_valid),
      .dr_binv_idx     (dr_binv_idx),
      .dr_binv_addr    (dr_binv_addr),
      .dr_binv_data    (dr_binv_data),
      .dr_snp_valid    (dr_snp_valid),
      .dr_snp_idx      (dr_snp_idx),
      .dr_snp_op       (dr_snp_op),
      .dr_snp_mask     (dr_snp_mask),
      .dr_snp_addr     (dr_snp_addr),
      .dr_sf_en        (dr_sf_en),
      .dr_sf_we        (dr_sf_we),
      .dr_sf_addr      (dr_sf_addr),
      .dr_sf_wdata     (dr_sf_wdata),
      .sf_rdata        (sf_rdata),
      .dr_init_done    (dr_init_done),
      .dr_retry_line   (dr_retry_line),
      .dr_retry_res    (dr_retry_res),
      .dr_err_valid    (dr_err_valid),
      .dr_err_src      (dr_err_src),
      .dr_err_op       (dr_err_op),
      .dr_err_addr     (dr_err_addr)
  );

  bn_home_sf #(
      .SETS(SETS),
      .WAYS(WAYS)
  ) u_sf (
      .clk        (clk),
      .dr_sf_en   (dr_sf_en),
      .dr_sf_we   (dr_sf_we),
      .dr_sf_addr (dr_sf_addr),
      .dr_sf_wdata(dr_sf_wdata),
      .sf_rdata   (sf_rdata)
  );

  bn_home_snoop #(
      .TT_ENTRIES(TT_ENTRIES)
  ) u_snoop (
      .clk         (clk),
      .rst_n       (rs_rst_n),
      .dr_snp_valid(dr_snp_valid),
      .dr_snp_idx  (dr_snp_idx),
      .dr_snp_op   (dr_snp_op),
      .dr_snp_mask (dr_snp_mask),
      .dr_snp_addr (dr_snp_addr),
      .snp_tx_valid(snp_tx_valid),
      .snp_tx_ready(snp_tx_ready),
      .snp_tx_mask (snp_tx_mask),
      .snp_tx_tag  (snp_tx_tag),
      .snp_tx_addr (snp_tx_addr),
      .sn_cnt_valid(sn_cnt_valid),
      .sn_cnt_idx  (sn_cnt_idx),
      .sn_cnt_acks (sn_cnt_acks),
      .sn_sent     (sn_sent),
      .sn_targets  (sn_targets)
  );

  bn_home_rsp_in #(
      .TT_ENTRIES(TT_ENTRIES)
  ) u_rsp_in (
      .clk         (clk),
      .rst_n       (rs_rst_n),
      .run         (rs_run),
      .rsp_rx_valid(rsp_rx_valid),
      .rsp_rx_ready(rsp_rx_ready),
      .rsp_rx_src  (rsp_rx_src),
      .rsp_rx_tag  (rsp_rx_tag),
      .rsp_rx_addr (rsp_rx_addr),
      .rsp_rx_line (rsp_rx_line),
      .rsp_rx_data (rsp_rx_data),
      .tt_addr_all (tt_addr_all),
      .tt_src_all  (tt_src_all),
      .tt_live     (tt_live),
      .tt_exp_ack  (tt_exp_ack),
      .tt_exp_data (tt_exp_data),
      .tt_exp_cack (tt_exp_cack),
      .tt_exp_wbd  (tt_exp_wbd),
      .tt_wbd_keep (tt_wbd_keep),
      .tt_binv     (tt_binv),
      .ri_ev_valid (ri_ev_valid),
      .ri_ev_idx   (ri_ev_idx),
      .ri_ev_kind  (ri_ev_kind),
      .ri_ev_data  (ri_ev_data),
      .ri_lb_claim (ri_lb_claim),
      .ri_lb_we    (ri_lb_we),
      .ri_lb_idx   (ri_lb_idx),
      .ri_lb_data  (ri_lb_data),
      .ri_err_valid(ri_err_valid),
      .ri_err_kind (ri_err_kind),
      .ri_err_src  (ri_err_src),
      .ri_err_op   (ri_err_op),
      .ri_err_addr (ri_err_addr)
  );

  bn_home_rsp_out u_rsp_out (
      .clk          (clk),
      .rst_n        (rs_rst_n),
      .tt_rsp_valid (tt_rsp_valid),
      .tt_rsp_idx   (tt_rsp_idx),
      .tt_rsp_op    (tt_rsp_op),
      .tt_rsp_dst   (tt_rsp_dst),
      .tt_rsp_addr  (tt_rsp_addr),
      .ro_take      (ro_take),
      .ro_sent_valid(ro_sent_valid),
      .ro_sent_idx  (ro_sent_idx),
      .ro_lb_re     (ro_lb_re),
      .ro_lb_idx    (ro_lb_idx),
      .lb_ro_gnt    (lb_ro_gnt),
      .lb_rdata     (lb_rdata),
      .rsp_tx_valid (rsp_tx_valid),
      .rsp_tx_ready (rsp_tx_ready),
      .rsp_tx_dst   (rsp_tx_dst),
      .rsp_tx_tag   (rsp_tx_tag),
      .rsp_tx_addr  (rsp_tx_addr),
      .rsp_tx_line  (rsp_tx_line),
      .rsp_tx_data  (rsp_tx_data)
  );

  bn_home_lbuf #(
      .TT_ENTRIES(TT_ENTRIES)
  ) u_lbuf (
      .clk         (clk),
      .rst_n       (rs_rst_n),
      .ri_lb_claim (ri_lb_claim),
      .ri_lb_we    (ri_lb_we),
      .ri_lb_idx   (ri_lb_idx),
      .ri_lb_data  (ri_lb_data),
      .mi_lb_we    (mi_lb_we),
      .mi_lb_widx  (mi_lb_widx),
      .mi_lb_wdata (mi_lb_wdata),
      .lb_mi_wready(lb_mi_wready),
      .ro_lb_re    (ro_lb_re),
      .ro_lb_idx   (ro_lb_idx),
      .lb_ro_gnt   (lb_ro_gnt),
      .mi_lb_re    (mi_lb_re),
      .mi_lb_ridx  (mi_lb_ridx),
      .lb_mi_rgnt  (lb_mi_rgnt),
      .lb_rdata    (lb_rdata)
  );

  bn_home_mem #(
      .TT_ENTRIES(TT_ENTRIES)
  ) u_mem (
      .clk             (clk),
      .rst_n           (rs_rst_n),
      .run             (rs_run),
      .tt_need_rd      (tt_need_rd),
      .tt_need_wr      (tt_need_wr),
      .tt_addr_all     (tt_addr_all),
      .mi_rd_take_valid(mi_rd_take_valid),
      .mi_rd_take_idx  (mi_rd_take_idx),
      .mi_rd_done_valid(mi_rd_done_valid),
      .mi_rd_done_idx  (mi_rd_done_idx),
      .mi_wr_take_valid(mi_wr_take_valid),
      .mi_wr_take_idx  (mi_wr_take_idx),
      .mi_wr_done_valid(mi_wr_done_valid),
      .mi_wr_done_idx  (mi_wr_done_idx),
      .mi_lb_we        (mi_lb_we),
      .mi_lb_widx      (mi_lb_widx),
      .mi_lb_wdata     (mi_lb_wdata),
      .lb_mi_wready    (lb_mi_wready),
      .mi_lb_re        (mi_lb_re),
      .mi_lb_ridx      (mi_lb_ridx),
      .lb_mi_rgnt      (lb_mi_rgnt),
      .lb_rdata        (lb_rdata),
      .mi_rd_issued    (mi_rd_issued),
      .mi_wr_issued    (mi_wr_issued),
      .mem_rd_req_valid(mem_rd_req_valid),
      .mem_rd_req_ready(mem_rd_req_ready),
      .mem_rd_req_addr (mem_rd_req_addr),
      .mem_rd_req_id   (mem_rd_req_id),
      .mem_rd_rsp_valid(mem_rd_rsp_valid),
      .mem_rd_rsp_ready(mem_rd_rsp_ready),
      .mem_rd_rsp_id   (mem_rd_rsp_id),
      .mem_rd_rsp_data (mem_rd_rsp_data),
      .mem_wr_req_valid(mem_wr_req_valid),
      .mem_wr_req_ready(mem_wr_req_ready),
      .mem_wr_req_addr (mem_wr_req_addr),
      .mem_wr_req_id   (mem_wr_req_id),
      .mem_wr_req_data (mem_wr_req_data),
      .mem_wr_rsp_valid(mem_wr_rsp_valid),
      .mem_wr_rsp_ready(mem_wr_rsp_ready),
      .mem_wr_rsp_id   (mem_wr_rsp_id)
  );

  bn_home_regs #(
      .SETS      (SETS),
      .WAYS      (WAYS),
      .MAX_OUT   (MAX_OUT),
      .TT_ENTRIES(TT_ENTRIES)
  ) u_regs (
      .clk          (clk),
      .rst_n        (rs_rst_n),
      .run          (rs_run),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .paddr        (paddr),
      .pwdata       (pwdata),
      .prdata       (prdata),
      .pready       (pready),
      .pslverr      (pslverr),
      .rg_slice_mask(rg_slice_mask),
      .rg_slice_id  (rg_slice_id),
      .dr_init_done (dr_init_done),
      .tt_used      (tt_used),
      .tt_binv_used (tt_binv_used),
      .iq_count     (iq_count),
      .iq_acc_valid (iq_acc_valid),
      .iq_acc_op    (iq_acc_op),
      .iq_err_valid (iq_err_valid),
      .iq_err_kind  (iq_err_kind),
      .iq_err_src   (iq_err_src),
      .iq_err_op    (iq_err_op),
      .iq_err_addr  (iq_err_addr),
      .dr_err_valid (dr_err_valid),
      .dr_err_src   (dr_err_src),
      .dr_err_op    (dr_err_op),
      .dr_err_addr  (dr_err_addr),
      .ri_err_valid (ri_err_valid),
      .ri_err_kind  (ri_err_kind),
      .ri_err_src   (ri_err_src),
      .ri_err_op    (ri_err_op),
      .ri_err_addr  (ri_err_addr),
      .sn_sent      (sn_sent),
      .sn_targets   (sn_targets),
      .dr_binv_valid(dr_binv_valid),
      .dr_retry_line(dr_retry_line),
      .dr_retry_res (dr_retry_res),
      .mi_rd_issued (mi_rd_issued),
      .mi_wr_issued (mi_wr_issued)
  );

endmodule
