module bn_ni (
    clk,
    rst_n,
    run,
    req_tx_valid,
    req_tx_ready,
    req_tx_dst,
    req_tx_tag,
    req_tx_addr,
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
    snp_rx_valid,
    snp_rx_ready,
    snp_rx_src,
    snp_rx_tag,
    snp_rx_addr,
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
    ni_valid_lk,
    ni_vc_lk,
    ni_head_lk,
    ni_tail_lk,
    ni_epoch_lk,
    ni_la_lk,
    ni_flit_lk,
    rt_credit,
    ej_valid_lk,
    ej_vc_lk,
    ej_head_lk,
    ej_tail_lk,
    ej_epoch_lk,
    ej_flit_lk,
    ni_credit,
    bc_stop,
    rc_epoch,
    rc_mode,
    rc_part,
    rc_dir,
    ni_busy,
    ni_rq_count,
    ni_err
);

  parameter MESH_X = 4;
  parameter MESH_Y = 4;
  parameter MESH_Z = 4;
  parameter NODE_ID = 0;

  `include "bn_defs.vh"
  `include "bn_mesh.vh"

  input clk;
  input rst_n;

  // high from the first cycle after the synchronized reset release
  input run;

  // agent ports
  input req_tx_valid;
  output req_tx_ready;
  input [NODE_W-1:0] req_tx_dst;
  input [TAG_W-1:0] req_tx_tag;
  input [ADDR_W-1:0] req_tx_addr;
  output req_rx_valid;
  input req_rx_ready;
  output [NODE_W-1:0] req_rx_src;
  output [TAG_W-1:0] req_rx_tag;
  output [ADDR_W-1:0] req_rx_addr;
  input snp_tx_valid;
  output snp_tx_ready;
  input [MASK_W-1:0] snp_tx_mask;
  input [TAG_W-1:0] snp_tx_tag;
  input [ADDR_W-1:0] snp_tx_addr;
  output snp_rx_valid;
  input snp_rx_ready;
  output [NODE_W-1:0] snp_rx_src;
  output [TAG_W-1:0] snp_rx_tag;
  output [ADDR_W-1:0] snp_rx_addr;
  input rsp_tx_valid;
  output rsp_tx_ready;
  input [NODE_W-1:0] rsp_tx_dst;
  input [TAG_W-1:0] rsp_tx_tag;
  input [ADDR_W-1:0] rsp_tx_addr;
  input rsp_tx_line;
  input [LINE_W-1:0] rsp_tx_data;
  output rsp_rx_valid;
  input rsp_rx_ready;
  output [NODE_W-1:0] rsp_rx_src;
  output [TAG_W-1:0] rsp_rx_tag;
  output [ADDR_W-1:0] rsp_rx_addr;
  output rsp_rx_line;
  output [LINE_W-1:0] rsp_rx_data;

  // injection: drives the D side of the router's Local input register
  output ni_valid_lk;
  output [VC_W-1:0] ni_vc_lk;
  output ni_head_lk;
  output ni_tail_lk;
  output ni_epoch_lk;
  output [NUM_PORTS-1:0] ni_la_lk;
  output [FLIT_W-1:0] ni_flit_lk;

  // credits from the router's Local input (pre-vertical VCs 0 to 3)
  input [NUM_VC-1:0] rt_credit;

  // ejection: the router's Local output register
  input ej_valid_lk;
  input [VC_W-1:0] ej_vc_lk;
  input ej_head_lk;
  input ej_tail_lk;
  input ej_epoch_lk;
  input [FLIT_W-1:0] ej_flit_lk;

  // credits for the router's Local output, one pulse wire per ejection VC (0 to 3)
  output [NUM_VC-1:0] ni_credit;

  // configuration
  input bc_stop;
  input rc_epoch;
  input [2*MODE_W-1:0] rc_mode;
  input [2*PART_W-1:0] rc_part;
  input [2*DIRSET_W-1:0] rc_dir;

  // drain status and error pulses
  output ni_busy;
  output [RQ_CNT_W-1:0] ni_rq_count;
  output [NUM_ERR-1:0] ni_err;


  localparam [MASK_W-1:0] IN_MESH = {MASK_W{1'b1}} >> (MASK_W - NODES);
  localparam [MASK_W-1:0] ONE_BIT = {{(MASK_W - 1) {1'b0}}, 1'b1};
  localparam integer NODE_COUNT = NODES;
  localparam [NODE_W:0] NODE_LIMIT = NODE_COUNT[NODE_W:0];
  localparam integer NODE_NUM = NODE_ID;
  localparam [NODE_W-1:0] SELF = NODE_NUM[NODE_W-1:0];
  localparam INFO_W = 1 + TAG_W + ADDR_W;
  localparam MSG_W = NODE_W + TAG_W + ADDR_W;
  localparam SNP1_W = 2 + FLIT_W;
  localparam EJ_CNT_W = 3;
  localparam COPY_DEPTH = 2;
  localparam COPY_CNT_W = 2;

  // running configuration
  wire [MODE_W-1:0] ni_mode = rc_epoch ? rc_mode[MODE_W+:MODE_W] : rc_mode[0+:MODE_W];
  wire [PART_W-1:0] ni_part = rc_epoch ? rc_part[PART_W+:PART_W] : rc_part[0+:PART_W];
  wire ni_mode_cp = ni_mode == MODE_CP;
  wire ni_mode_serial = ni_mode == MODE_SERIAL;
  wire ni_mode_tree = ~ni_mode_cp & ~ni_mode_serial;
  wire ni_open = run & ~bc_stop;

  wire ni_req_grant;
  wire ni_snp_grant;
  wire ni_recycle_grant;
  wire ni_rsp_grant;
  wire ni_rsp_busy;

  // request and response sends
  wire ni_req_in_mesh = {1'b0, req_tx_dst} < NODE_LIMIT;
  wire ni_req_valid = ni_open & req_tx_valid & ni_req_in_mesh;
  wire ni_rsp_in_mesh = {1'b0, rsp_tx_dst} < NODE_LIMIT;
  wire ni_rsp_valid = ni_open & rsp_tx_valid & ni_rsp_in_mesh & ~ni_rsp_busy;

  assign req_tx_ready = ni_open & (~ni_req_in_mesh | ni_req_grant);
  assign rsp_tx_ready = ni_open & ~ni_rsp_busy & (~ni_rsp_in_mesh | ni_rsp_grant);

  // snoop send by the running mode
  wire [MASK_W-1:0] ni_snp_in_mask = snp_tx_mask & IN_MESH;
  wire ni_snp_empty = ~|ni_snp_in_mask;
  wire ni_snp_outside = |(snp_tx_mask & ~IN_MESH);
  // The send ready never looks at the mask: a snoop without a destination waits for its turn like
  // any other, is taken and sends nothing.
  wire ni_snp_offer = ni_open & snp_tx_valid;
  wire ni_snp_work = ni_snp_offer & ~ni_snp_empty;
  wire [INFO_W-1:0] ni_snp_info = {rc_epoch, snp_tx_tag, snp_tx_addr};

  wire ni_plan_ready;
  wire ni_plan_valid;
  wire ni_plan_busy;
  wire [MAX_PARTS-1:0] ni_plan_copy;
  wire [MAX_PARTS*NODE_W-1:0] ni_plan_contact;
  wire [MAX_PARTS*MASK_W-1:0] ni_plan_share;
  wire [INFO_W-1:0] ni_plan_info;
  wire ni_copy_ready;
  wire ni_copy_valid;
  wire ni_copy_take;
  wire ni_copy_busy;
  wire [NODE_W-1:0] ni_copy_contact;
  wire [MASK_W-1:0] ni_copy_share;
  wire [INFO_W-1:0] ni_copy_info;
  wire ni_serial_ready;
  wire ni_serial_valid;
  wire ni_serial_take;
  wire [MASK_W-1:0] ni_serial_mask;
  wire [NODE_W-1:0] ni_serial_contact;
  wire [INFO_W-1:0] ni_serial_info;

  bn_mc_planner #(
      .MESH_X (MESH_X),
      .MESH_Y (MESH_Y),
      .MESH_Z (MESH_Z),
      .NODE_ID(NODE_ID),
      .INFO_W (INFO_W)
  ) u_planner (
      .clk           (clk),
      .rst_n         (rst_n),
      .pl_in_valid   (ni_snp_work & ni_mode_cp),
      .pl_in_ready   (ni_plan_ready),
      .pl_in_mask    (ni_snp_in_mask),
      .pl_in_part    (ni_part),
      .pl_in_info    (ni_snp_info),
      .pl_out_valid  (ni_plan_valid),
      .pl_out_ready  (ni_copy_ready),
      .pl_out_copy   (ni_plan_copy),
      .pl_out_contact(ni_plan_contact),
      .pl_out_share  (ni_plan_share),
      .pl_out_info   (ni_plan_info),
      .pl_busy       (ni_plan_busy)
  );

  bn_mc_copyq #(
      .INFO_W(INFO_W),
      .DEPTH (COPY_DEPTH),
      .CNT_W (COPY_CNT_W)
  ) u_copyq (
      .clk           (clk),
      .rst_n         (rst_n),
      .mc_in_valid   (ni_plan_valid),
      .mc_in_ready   (ni_copy_ready),
      .mc_in_copy    (ni_plan_copy),
      .mc_in_contact (ni_plan_contact),
      .mc_in_share   (ni_plan_share),
      .mc_in_info    (ni_plan_info),
      .mc_out_valid  (ni_copy_valid),
      .mc_out_take   (ni_copy_take),
      .mc_out_contact(ni_copy_contact),
      .mc_out_share  (ni_copy_share),
      .mc_out_info   (ni_copy_info),
      .mc_busy       (ni_copy_busy)
  );

  bn_ni_serial #(
      .INFO_W(INFO_W)
  ) u_serial (
      .clk           (clk),
      .rst_n         (rst_n),
      .ni_load       (ni_snp_offer & ni_mode_serial),
      .ni_load_ready (ni_serial_ready),
      .ni_load_mask  (ni_snp_in_mask),
      .ni_load_info  (ni_snp_info),
      .ni_out_valid  (ni_serial_valid),
      .ni_out_take   (ni_serial_take),
      .ni_out_mask   (ni_serial_mask),
      .ni_out_contact(ni_serial_contact),
      .ni_out_info   (ni_serial_info)
  );

  // snoop requester: queued copies go ahead of a new tree snoop
  wire ni_snp_direct = ni_snp_offer & ni_mode_tree & ~ni_serial_valid & ~ni_copy_valid;
  wire ni_snp_valid = ni_serial_valid | ni_copy_valid | ni_snp_direct;
  wire ni_snp_direct_grant = ni_snp_grant & ~ni_serial_valid & ~ni_copy_valid;
  wire ni_snp_void = ni_snp_direct & ni_snp_empty;
  wire ni_copy_turn = ~ni_serial_valid & ni_copy_valid;
  wire [MASK_W-1:0] ni_copy_route = ONE_BIT << ni_copy_contact;

  assign ni_serial_take = ni_snp_grant & ni_serial_valid;
  assign ni_copy_take = ni_snp_grant & ni_copy_turn;
  assign snp_tx_ready = ni_open & (ni_mode_cp ? ni_plan_ready :
      ni_mode_serial ? ni_serial_ready : ni_snp_direct_grant);

  wire [MASK_W-1:0] ni_snp_mask = ni_serial_valid ? ni_serial_mask :
      ni_copy_valid ? ni_copy_share : ni_snp_in_mask;
  wire [MASK_W-1:0] ni_snp_route = ni_serial_valid ? ni_serial_mask :
      ni_copy_valid ? ni_copy_route : ni_snp_in_mask;
  wire [NODE_W-1:0] ni_snp_contact = ni_serial_valid ? ni_serial_contact :
      ni_copy_valid ? ni_copy_contact : SELF;
  wire [INFO_W-1:0] ni_snp_send_info = ni_serial_valid ? ni_serial_info :
      ni_copy_valid ? ni_copy_info : ni_snp_info;

  // recycle queue
  wire ni_recycle_valid;
  wire ni_rq_full;
  wire [FLIT_W:0] ni_recycle_front;

  bn_ni_inject #(
      .MESH_X (MESH_X),
      .MESH_Y (MESH_Y),
      .MESH_Z (MESH_Z),
      .NODE_ID(NODE_ID)
  ) u_inject (
      .clk             (clk),
      .rst_n           (rst_n),
      .rc_epoch        (rc_epoch),
      .ni_dir_bank0    (rc_dir[0+:DIRTAB_W]),
      .ni_dir_bank1    (rc_dir[NUM_DIR_TABLES*DIRTAB_W+:DIRTAB_W]),
      .ni_req_valid    (ni_req_valid),
      .ni_req_grant    (ni_req_grant),
      .ni_req_dst      (req_tx_dst),
      .ni_req_tag      (req_tx_tag),
      .ni_req_addr     (req_tx_addr),
      .ni_snp_valid    (ni_snp_valid),
      .ni_snp_grant    (ni_snp_grant),
      .ni_snp_void     (ni_snp_void),
      .ni_snp_mask     (ni_snp_mask),
      .ni_snp_route    (ni_snp_route),
      .ni_snp_contact  (ni_snp_contact),
      .ni_snp_epoch    (ni_snp_send_info[INFO_W-1]),
      .ni_snp_tag      (ni_snp_send_info[ADDR_W+:TAG_W]),
      .ni_snp_addr     (ni_snp_send_info[0+:ADDR_W]),
      .ni_recycle_valid(ni_recycle_valid),
      .ni_recycle_grant(ni_recycle_grant),
      .ni_recycle_flit (ni_recycle_front[FLIT_W-1:0]),
      .ni_recycle_epoch(ni_recycle_front[FLIT_W]),
      .ni_rsp_valid    (ni_rsp_valid),
      .ni_rsp_grant    (ni_rsp_grant),
      .ni_rsp_dst      (rsp_tx_dst),
      .ni_rsp_tag      (rsp_tx_tag),
      .ni_rsp_addr     (rsp_tx_addr),
      .ni_rsp_line     (rsp_tx_line),
      .ni_rsp_data     (rsp_tx_data),
      .ni_rsp_busy     (ni_rsp_busy),
      .rt_credit       (rt_credit[NUM_VCC-1:0]),
      .ni_valid_lk     (ni_valid_lk),
      .ni_vc_lk        (ni_vc_lk),
      .ni_head_lk      (ni_head_lk),
      .ni_tail_lk      (ni_tail_lk),
      .ni_epoch_lk     (ni_epoch_lk),
      .ni_la_lk        (ni_la_lk),
      .ni_flit_lk      (ni_flit_lk)
  );

  // error pulses
  reg [NUM_ERR-1:0] ni_err_q;
  wire ni_snp_send = snp_tx_valid & snp_tx_ready;
  wire ni_req_drop = req_tx_valid & req_tx_ready & ~ni_req_in_mesh;
  wire ni_rsp_drop = rsp_tx_valid & rsp_tx_ready & ~ni_rsp_in_mesh;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ni_err_q <= {NUM_ERR{1'b0}};
    end else begin
      ni_err_q[ERR_EMPTY_MASK]  <= ni_snp_send & ni_snp_empty;
      ni_err_q[ERR_OUT_OF_MESH] <= (ni_snp_send & ni_snp_outside) | ni_req_drop | ni_rsp_drop;
    end
  end

  assign ni_err = ni_err_q;

  // ejection by VC class
  wire [VCC_W-1:0] ni_ej_class = ej_vc_lk[VCC_W-1:0];
  wire [MODE_W-1:0] ni_ej_mode = ej_epoch_lk ? rc_mode[MODE_W+:MODE_W] : rc_mode[0+:MODE_W];
  wire ni_ej_recycle = ni_ej_mode == MODE_CP;
  wire [MSG_W-1:0] ni_ej_msg = {
    ej_flit_lk[HDR_SRC_HI:HDR_SRC_LO],
    ej_flit_lk[HDR_TAG_HI:HDR_TAG_LO],
    ej_flit_lk[HDR_ADDR_HI:HDR_ADDR_LO]
  };
  wire ni_unused = ej_head_lk | ej_vc_lk[VC_SET_BIT] | (|rt_credit) | (|rc_dir);

  wire ni_req_front;
  wire [MSG_W-1:0] ni_req_msg;
  wire [EJ_CNT_W-1:0] ni_req_count;
  wire ni_req_credit;
  wire ni_snp1_front;
  wire [SNP1_W-1:0] ni_snp1_entry;
  wire [EJ_CNT_W-1:0] ni_snp1_count;
  wire ni_snp1_credit;
  wire ni_snp1_take;
  wire ni_snp2_front;
  wire [MSG_W-1:0] ni_snp2_msg;
  wire [EJ_CNT_W-1:0] ni_snp2_count;
  wire ni_snp2_credit;
  wire [EJ_CNT_W-1:0] ni_rsp_count;
  wire ni_rsp_credit;
  wire [1:0] ni_snp_sel;
  wire ni_snp2_take = ni_snp_sel[1] & snp_rx_ready;

  bn_ni_ej_lane #(
      .WIDTH(MSG_W),
      .DEPTH(EJ_DEPTH),
      .CNT_W(EJ_CNT_W)
  ) u_req_lane (
      .clk           (clk),
      .rst_n         (rst_n),
      .ni_arrive     (ej_valid_lk & (ni_ej_class == VCC_REQ)),
      .ni_arrive_data(ni_ej_msg),
      .ni_front_valid(ni_req_front),
      .ni_front_data (ni_req_msg),
      .ni_take       (req_rx_ready),
      .ni_count      (ni_req_count),
      .ni_credit     (ni_req_credit)
  );

  assign req_rx_valid = ni_req_front;
  assign {req_rx_src, req_rx_tag, req_rx_addr} = ni_req_msg;

  bn_ni_ej_lane #(
      .WIDTH(SNP1_W),
      .DEPTH(EJ_DEPTH),
      .CNT_W(EJ_CNT_W)
  ) u_snp1_lane (
      .clk           (clk),
      .rst_n         (rst_n),
      .ni_arrive     (ej_valid_lk & (ni_ej_class == VCC_SNP1)),
      .ni_arrive_data({ni_ej_recycle, ej_epoch_lk, ej_flit_lk}),
      .ni_front_valid(ni_snp1_front),
      .ni_front_data (ni_snp1_entry),
      .ni_take       (ni_snp1_take),
      .ni_count      (ni_snp1_count),
      .ni_credit     (ni_snp1_credit)
  );

  bn_ni_ej_lane #(
      .WIDTH(MSG_W),
      .DEPTH(EJ_DEPTH),
      .CNT_W(EJ_CNT_W)
  ) u_snp2_lane (
      .clk           (clk),
      .rst_n         (rst_n),
      .ni_arrive     (ej_valid_lk & (ni_ej_class == VCC_SNP2)),
      .ni_arrive_data(ni_ej_msg),
      .ni_front_valid(ni_snp2_front),
      .ni_front_data (ni_snp2_msg),
      .ni_take       (ni_snp2_take),
      .ni_count      (ni_snp2_count),
      .ni_credit     (ni_snp2_credit)
  );

  // phase-1 copies of a column-partition epoch go to the recycle queue, never to the agent
  wire ni_snp1_recycle = ni_snp1_entry[SNP1_W-1];
  wire ni_rq_push = ni_snp1_front & ni_snp1_recycle & (~ni_rq_full | ni_recycle_grant);

  assign ni_snp1_take = ni_rq_push | (ni_snp_sel[0] & snp_rx_ready);

  bn_fifo #(
      .WIDTH(FLIT_W + 1),
      .DEPTH(RQ_DEPTH),
      .CNT_W(RQ_CNT_W)
  ) u_recycle (
      .clk     (clk),
      .rst_n   (rst_n),
      .ff_push (ni_rq_push),
      .ff_din  (ni_snp1_entry[FLIT_W:0]),
      .ff_pop  (ni_recycle_grant),
      .ff_dout (ni_recycle_front),
      .ff_valid(ni_recycle_valid),
      .ff_full (ni_rq_full),
      .ff_count(ni_rq_count)
  );

  // snoop sink, held on its choice while the agent stalls
  wire [1:0] ni_snp_avail = {ni_snp2_front, ni_snp1_front & ~ni_snp1_recycle};
  reg [1:0] ni_snp_sel_q;
  reg ni_snp_hold_q;

  bn_rr_arb #(
      .N(2)
  ) u_sink_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .arb_req(ni_snp_hold_q ? (ni_snp_avail & ni_snp_sel_q) : ni_snp_avail),
      .arb_adv(snp_rx_valid & snp_rx_ready),
      .arb_gnt(ni_snp_sel)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ni_snp_sel_q  <= 2'b00;
      ni_snp_hold_q <= 1'b0;
    end else begin
      ni_snp_sel_q  <= ni_snp_sel;
      ni_snp_hold_q <= snp_rx_valid & ~snp_rx_ready;
    end
  end

  assign snp_rx_valid = |ni_snp_sel;
  assign snp_rx_src = ni_snp_sel[0] ? ni_snp1_entry[HDR_SRC_HI:HDR_SRC_LO] :
      ni_snp2_msg[TAG_W+ADDR_W+:NODE_W];
  assign snp_rx_tag = ni_snp_sel[0] ? ni_snp1_entry[HDR_TAG_HI:HDR_TAG_LO] :
      ni_snp2_msg[ADDR_W+:TAG_W];
  assign snp_rx_addr = ni_snp_sel[0] ? ni_snp1_entry[HDR_ADDR_HI:HDR_ADDR_LO] :
      ni_snp2_msg[0+:ADDR_W];

  // response sink with line reassembly
  bn_ni_rsp_sink u_rsp_sink (
      .clk           (clk),
      .rst_n         (rst_n),
      .ni_arrive     (ej_valid_lk & (ni_ej_class == VCC_RSP)),
      .ni_arrive_tail(ej_tail_lk),
      .ni_arrive_flit(ej_flit_lk),
      .rsp_rx_valid  (rsp_rx_valid),
      .rsp_rx_ready  (rsp_rx_ready),
      .rsp_rx_src    (rsp_rx_src),
      .rsp_rx_tag    (rsp_rx_tag),
      .rsp_rx_addr   (rsp_rx_addr),
      .rsp_rx_line   (rsp_rx_line),
      .rsp_rx_data   (rsp_rx_data),
      .ni_count      (ni_rsp_count),
      .ni_credit     (ni_rsp_credit)
  );

  assign ni_credit = {
    {(NUM_VC - NUM_VCC) {1'b0}}, ni_rsp_credit, ni_snp2_credit, ni_snp1_credit, ni_req_credit
  };

  // drain status, credits still owed are not work
  assign ni_busy = ni_rsp_busy | ni_serial_valid | ni_plan_busy | ni_copy_busy |
      (|ni_req_count) | (|ni_snp1_count) | (|ni_snp2_count) | (|ni_rsp_count) | ni_recycle_valid;

endmodule
