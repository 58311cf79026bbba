module bn_tile (
    clk,
    rst_n,
    run,
    li_valid_lk,
    li_vc_lk,
    li_head_lk,
    li_tail_lk,
    li_epoch_lk,
    li_la_lk,
    li_flit_lk,
    li_credit,
    lo_valid_lk,
    lo_vc_lk,
    lo_head_lk,
    lo_tail_lk,
    lo_epoch_lk,
    lo_la_lk,
    lo_flit_lk,
    lo_credit,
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
    bc_stop,
    bc_load,
    bc_switch,
    bc_sweep,
    bc_mode,
    bc_part,
    bc_elev,
    tl_flag,
    tl_rq_count,
    tl_err,
    tl_trav
);

  parameter MESH_X = 4;
  parameter MESH_Y = 4;
  parameter MESH_Z = 4;
  parameter NODE_ID = 0;

  `include "bn_defs.vh"
  `include "bn_mesh.vh"

  // mesh ports E to D, port p at lane p - 1
  localparam MESH_PORTS = NUM_PORTS - 1;

  input clk;
  input rst_n;
  input run;

  // links into the input registers
  input [MESH_PORTS-1:0] li_valid_lk;
  input [MESH_PORTS*VC_W-1:0] li_vc_lk;
  input [MESH_PORTS-1:0] li_head_lk;
  input [MESH_PORTS-1:0] li_tail_lk;
  input [MESH_PORTS-1:0] li_epoch_lk;
  input [MESH_PORTS*NUM_PORTS-1:0] li_la_lk;
  input [MESH_PORTS*FLIT_W-1:0] li_flit_lk;
  output [MESH_PORTS*NUM_VC-1:0] li_credit;

  // links out of the output registers
  output [MESH_PORTS-1:0] lo_valid_lk;
  output [MESH_PORTS*VC_W-1:0] lo_vc_lk;
  output [MESH_PORTS-1:0] lo_head_lk;
  output [MESH_PORTS-1:0] lo_tail_lk;
  output [MESH_PORTS-1:0] lo_epoch_lk;
  output [MESH_PORTS*NUM_PORTS-1:0] lo_la_lk;
  output [MESH_PORTS*FLIT_W-1:0] lo_flit_lk;
  input [MESH_PORTS*NUM_VC-1:0] lo_credit;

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

  // configuration broadcast
  input bc_stop;
  input bc_load;
  input bc_switch;
  input bc_sweep;
  input [MODE_W-1:0] bc_mode;
  input [PART_W-1:0] bc_part;
  input [ELEV_W-1:0] bc_elev;

  // drain status, errors and traversals
  output tl_flag;
  output [RQ_CNT_W-1:0] tl_rq_count;
  output [NUM_ERR-1:0] tl_err;
  output [NUM_PORTS-1:0] tl_trav;

  wire rc_epoch;
  wire [2*MODE_W-1:0] rc_mode;
  wire [2*PART_W-1:0] rc_part;
  wire [2*DIRSET_W-1:0] rc_dir;
  wire rc_link_en;

  wire ni_valid_lk;
  wire [VC_W-1:0] ni_vc_lk;
  wire ni_head_lk;
  wire ni_tail_lk;
  wire ni_epoch_lk;
  wire [NUM_PORTS-1:0] ni_la_lk;
  wire [FLIT_W-1:0] ni_flit_lk;
  wire [NUM_VC-1:0] ni_credit;
  wire ni_busy;

  wire [NUM_PORTS*NUM_VC-1:0] rt_credit;
  wire [NUM_PORTS-1:0] rt_lo_valid_lk;
  wire [NUM_PORTS*VC_W-1:0] rt_lo_vc_lk;
  wire [NUM_PORTS-1:0] rt_lo_head_lk;
  wire [NUM_PORTS-1:0] rt_lo_tail_lk;
  wire [NUM_PORTS-1:0] rt_lo_epoch_lk;
  wire [NUM_PORTS*NUM_PORTS-1:0] rt_lo_la_lk;
  wire [NUM_PORTS*FLIT_W-1:0] rt_lo_flit_lk;
  wire rt_busy;

  reg tl_flag_q;

  // configuration banks
  bn_route_cfg #(
      .MESH_X (MESH_X),
      .MESH_Y (MESH_Y),
      .MESH_Z (MESH_Z),
      .NODE_ID(NODE_ID)
  ) u_route_cfg (
      .clk       (clk),
      .rst_n     (rst_n),
      .bc_load   (bc_load),
      .bc_switch (bc_switch),
      .bc_mode   (bc_mode),
      .bc_part   (bc_part),
      .bc_elev   (bc_elev),
      .rc_epoch  (rc_epoch),
      .rc_mode   (rc_mode),
      .rc_part   (rc_part),
      .rc_elev   (),
      .rc_dir    (rc_dir),
      .rc_link_en(rc_link_en)
  );

  // router, Local port at lane 0
  bn_router #(
      .MESH_X (MESH_X),
      .MESH_Y (MESH_Y),
      .MESH_Z (MESH_Z),
      .NODE_ID(NODE_ID)
  ) u_router (
      .clk        (clk),
      .rst_n      (rst_n),
      .li_valid_lk({li_valid_lk, ni_valid_lk}),
      .li_vc_lk   ({li_vc_lk, ni_vc_lk}),
      .li_head_lk ({li_head_lk, ni_head_lk}),
      .li_tail_lk ({li_tail_lk, ni_tail_lk}),
      .li_epoch_lk({li_epoch_lk, ni_epoch_lk}),
      .li_la_lk   ({li_la_lk, ni_la_lk}),
      .li_flit_lk ({li_flit_lk, ni_flit_lk}),
      .rt_credit  (rt_credit),
      .lo_valid_lk(rt_lo_valid_lk),
      .lo_vc_lk   (rt_lo_vc_lk),
      .lo_head_lk (rt_lo_head_lk),
      .lo_tail_lk (rt_lo_tail_lk),
      .lo_epoch_lk(rt_lo_epoch_lk),
      .lo_la_lk   (rt_lo_la_lk),
      .lo_flit_lk (rt_lo_flit_lk),
      .dn_credit  ({lo_credit, ni_credit}),
      .rc_epoch   (rc_epoch),
      .rc_mode    (rc_mode),
      .rc_dir     (rc_dir),
      .rc_link_en (rc_link_en),
      .rt_busy    (rt_busy),
      .rt_trav    (tl_trav)
  );

  assign li_credit = rt_credit[NUM_PORTS*NUM_VC-1:NUM_VC];
  assign lo_valid_lk = rt_lo_valid_lk[NUM_PORTS-1:1];
  assign lo_vc_lk = rt_lo_vc_lk[NUM_PORTS*VC_W-1:VC_W];
  assign lo_head_lk = rt_lo_head_lk[NUM_PORTS-1:1];
  assign lo_tail_lk = rt_lo_tail_lk[NUM_PORTS-1:1];
  assign lo_epoch_lk = rt_lo_epoch_lk[NUM_PORTS-1:1];
  assign lo_la_lk = rt_lo_la_lk[NUM_PORTS*NUM_PORTS-1:NUM_PORTS];
  assign lo_flit_lk = rt_lo_flit_lk[NUM_PORTS*FLIT_W-1:FLIT_W];

  // network interface
  bn_ni #(
      .MESH_X (MESH_X),
      .MESH_Y (MESH_Y),
      .MESH_Z (MESH_Z),
      .NODE_ID(NODE_ID)
  ) u_ni (
      .clk         (clk),
      .rst_n       (rst_n),
      .run         (run),
      .req_tx_valid(req_tx_valid),
      .req_tx_ready(req_tx_ready),
      .req_tx_dst  (req_tx_dst),
      .req_tx_tag  (req_tx_tag),
      .req_tx_addr (req_tx_addr),
      .req_rx_valid(req_rx_valid),
      .req_rx_ready(req_rx_ready),
      .req_rx_src  (req_rx_src),
      .req_rx_tag  (req_rx_tag),
      .req_rx_addr (req_rx_addr),
      .snp_tx_valid(snp_tx_valid),
      .snp_tx_ready(snp_tx_ready),
      .snp_tx_mask (snp_tx_mask),
      .snp_tx_tag  (snp_tx_tag),
      .snp_tx_addr (snp_tx_addr),
      .snp_rx_valid(snp_rx_valid),
      .snp_rx_ready(snp_rx_ready),
      .snp_rx_src  (snp_rx_src),
      .snp_rx_tag  (snp_rx_tag),
      .snp_rx_addr (snp_rx_addr),
      .rsp_tx_valid(rsp_tx_valid),
      .rsp_tx_ready(rsp_tx_ready),
      .rsp_tx_dst  (rsp_tx_dst),
      .rsp_tx_tag  (rsp_tx_tag),
      .rsp_tx_addr (rsp_tx_addr),
      .rsp_tx_line (rsp_tx_line),
      .rsp_tx_data (rsp_tx_data),
      .rsp_rx_valid(rsp_rx_valid),
      .rsp_rx_ready(rsp_rx_ready),
      .rsp_rx_src  (rsp_rx_src),
      .rsp_rx_tag  (rsp_rx_tag),
      .rsp_rx_addr (rsp_rx_addr),
      .rsp_rx_line (rsp_rx_line),
      .rsp_rx_data (rsp_rx_data),
      .ni_valid_lk (ni_valid_lk),
      .ni_vc_lk    (ni_vc_lk),
      .ni_head_lk  (ni_head_lk),
      .ni_tail_lk  (ni_tail_lk),
      .ni_epoch_lk (ni_epoch_lk),
      .ni_la_lk    (ni_la_lk),
      .ni_flit_lk  (ni_flit_lk),
      .rt_credit   (rt_credit[NUM_VC-1:0]),
      .ej_valid_lk (rt_lo_valid_lk[0]),
      .ej_vc_lk    (rt_lo_vc_lk[VC_W-1:0]),
      .ej_head_lk  (rt_lo_head_lk[0]),
      .ej_tail_lk  (rt_lo_tail_lk[0]),
      .ej_epoch_lk (rt_lo_epoch_lk[0]),
      .ej_flit_lk  (rt_lo_flit_lk[FLIT_W-1:0]),
      .ni_credit   (ni_credit),
      .bc_stop     (bc_stop),
      .rc_epoch    (rc_epoch),
      .rc_mode     (rc_mode),
      .rc_part     (rc_part),
      .rc_dir      (rc_dir),
      .ni_busy     (ni_busy),
      .ni_rq_count (tl_rq_count),
      .ni_err      (tl_err)
  );

  // drain sticky flag
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tl_flag_q <= 1'b0;
    end else if (bc_sweep) begin
      tl_flag_q <= rt_busy | ni_busy;
    end else begin
      tl_flag_q <= tl_flag_q | rt_busy | ni_busy;
    end
  end

  assign tl_flag = tl_flag_q;

endmodule
