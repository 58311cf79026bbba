module bn_noc (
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
    rsp_rx_data
);

  parameter MESH_X = 4;
  parameter MESH_Y = 4;
  parameter MESH_Z = 4;

  `include "bn_defs.vh"
  `include "bn_mesh.vh"
  `include "bn_regs.vh"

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

  // agent ports, node n at lane n
  input [NODES-1:0] req_tx_valid;
  output [NODES-1:0] req_tx_ready;
  input [NODES*NODE_W-1:0] req_tx_dst;
  input [NODES*TAG_W-1:0] req_tx_tag;
  input [NODES*ADDR_W-1:0] req_tx_addr;
  output [NODES-1:0] req_rx_valid;
  input [NODES-1:0] req_rx_ready;
  output [NODES*NODE_W-1:0] req_rx_src;
  output [NODES*TAG_W-1:0] req_rx_tag;
  output [NODES*ADDR_W-1:0] req_rx_addr;
  input [NODES-1:0] snp_tx_valid;
  output [NODES-1:0] snp_tx_ready;
  input [NODES*MASK_W-1:0] snp_tx_mask;
  input [NODES*TAG_W-1:0] snp_tx_tag;
  input [NODES*ADDR_W-1:0] snp_tx_addr;
  output [NODES-1:0] snp_rx_valid;
  input [NODES-1:0] snp_rx_ready;
  output [NODES*NODE_W-1:0] snp_rx_src;
  output [NODES*TAG_W-1:0] snp_rx_tag;
  output [NODES*ADDR_W-1:0] snp_rx_addr;
  input [NODES-1:0] rsp_tx_valid;
  output [NODES-1:0] rsp_tx_ready;
  input [NODES*NODE_W-1:0] rsp_tx_dst;
  input [NODES*TAG_W-1:0] rsp_tx_tag;
  input [NODES*ADDR_W-1:0] rsp_tx_addr;
  input [NODES-1:0] rsp_tx_line;
  input [NODES*LINE_W-1:0] rsp_tx_data;
  output [NODES-1:0] rsp_rx_valid;
  input [NODES-1:0] rsp_rx_ready;
  output [NODES*NODE_W-1:0] rsp_rx_src;
  output [NODES*TAG_W-1:0] rsp_rx_tag;
  output [NODES*ADDR_W-1:0] rsp_rx_addr;
  output [NODES-1:0] rsp_rx_line;
  output [NODES*LINE_W-1:0] rsp_rx_data;

  localparam MESH_PORTS = NUM_PORTS - 1;
  localparam RQ_SUM_W = 9;

  wire rs_rst_n;
  wire rs_run;

  wire ct_stop;
  wire ct_load;
  wire ct_switch;
  wire ct_sweep;
  wire [MODE_W-1:0] ct_mode;
  wire [PART_W-1:0] ct_part;
  wire [ELEV_W-1:0] ct_elev;

  wire [NODES-1:0] bc_stop;
  wire [NODES-1:0] bc_load;
  wire [NODES-1:0] bc_switch;
  wire [NODES-1:0] bc_sweep;
  wire [NODES*MODE_W-1:0] bc_mode;
  wire [NODES*PART_W-1:0] bc_part;
  wire [NODES*ELEV_W-1:0] bc_elev;

  wire [NODES-1:0] tl_flag;
  wire [NODES*RQ_CNT_W-1:0] tl_rq_count;
  wire [NODES*NUM_ERR-1:0] tl_err;
  wire [NODES*NUM_PORTS-1:0] tl_trav;
  wire dr_flag;
  wire [RQ_SUM_W-1:0] dr_rq_sum;

  // mesh links, node n port p at lane n * MESH_PORTS + p - 1
  wire [NODES*MESH_PORTS-1:0] li_valid_lk;
  wire [NODES*MESH_PORTS*VC_W-1:0] li_vc_lk;
  wire [NODES*MESH_PORTS-1:0] li_head_lk;
  wire [NODES*MESH_PORTS-1:0] li_tail_lk;
  wire [NODES*MESH_PORTS-1:0] li_epoch_lk;
  wire [NODES*MESH_PORTS*NUM_PORTS-1:0] li_la_lk;
  wire [NODES*MESH_PORTS*FLIT_W-1:0] li_flit_lk;
  wire [NODES*MESH_PORTS*NUM_VC-1:0] li_credit;
  wire [NODES*MESH_PORTS-1:0] lo_valid_lk;
  wire [NODES*MESH_PORTS*VC_W-1:0] lo_vc_lk;
  wire [NODES*MESH_PORTS-1:0] lo_head_lk;
  wire [NODES*MESH_PORTS-1:0] lo_tail_lk;
  wire [NODES*MESH_PORTS-1:0] lo_epoch_lk;
  wire [NODES*MESH_PORTS*NUM_PORTS-1:0] lo_la_lk;
  wire [NODES*MESH_PORTS*FLIT_W-1:0] lo_flit_lk;
  wire [NODES*MESH_PORTS*NUM_VC-1:0] lo_credit;

  bn_reset_sync u_reset_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .rs_rst_n(rs_rst_n),
      .rs_run  (rs_run)
  );

  // controller and sideband trees
  bn_reconf #(
      .MESH_X(MESH_X),
      .MESH_Y(MESH_Y),
      .MESH_Z(MESH_Z)
  ) u_reconf (
      .clk      (clk),
      .rst_n    (rs_rst_n),
      .run      (rs_run),
      .psel     (psel),
      .penable  (penable),
      .pwrite   (pwrite),
      .paddr    (paddr),
      .pwdata   (pwdata),
      .prdata   (prdata),
      .pready   (pready),
      .pslverr  (pslverr),
      .ct_stop  (ct_stop),
      .ct_load  (ct_load),
      .ct_switch(ct_switch),
      .ct_sweep (ct_sweep),
      .ct_mode  (ct_mode),
      .ct_part  (ct_part),
      .ct_elev  (ct_elev),
      .dr_flag  (dr_flag),
      .dr_rq_sum(dr_rq_sum),
      .tl_err   (tl_err),
      .tl_trav  (tl_trav)
  );

  bn_cfg_bcast #(
      .MESH_X(MESH_X),
      .MESH_Y(MESH_Y),
      .MESH_Z(MESH_Z)
  ) u_cfg_bcast (
      .clk      (clk),
      .rst_n    (rs_rst_n),
      .ct_stop  (ct_stop),
      .ct_load  (ct_load),
      .ct_switch(ct_switch),
      .ct_sweep (ct_sweep),
      .ct_mode  (ct_mode),
      .ct_part  (ct_part),
      .ct_elev  (ct_elev),
      .bc_stop  (bc_stop),
      .bc_load  (bc_load),
      .bc_switch(bc_switch),
      .bc_sweep (bc_sweep),
      .bc_mode  (bc_mode),
      .bc_part  (bc_part),
      .bc_elev  (bc_elev)
  );

  bn_drain_tree #(
      .MESH_X(MESH_X),
      .MESH_Y(MESH_Y),
      .MESH_Z(MESH_Z)
  ) u_drain_tree (
      .clk        (clk),
      .rst_n      (rs_rst_n),
      .tl_flag    (tl_flag),
      .tl_rq_count(tl_rq_count),
      .dr_flag    (dr_flag),
      .dr_rq_sum  (dr_rq_sum)
  );

  // tile grid
  genvar n;
  genvar p;
  generate
    for (n = 0; n < NODES; n = n + 1) begin : g_node
      for (p = 1; p < NUM_PORTS; p = p + 1) begin : g_port
        localparam LANE = n * MESH_PORTS + p - 1;
        if (port_exists(n, p) != 0) begin : g_link
          localparam PEER = node_nbr(n, p) * MESH_PORTS + port_opposite(p) - 1;

          assign li_valid_lk[LANE] = lo_valid_lk[PEER];
          assign li_vc_lk[LANE*VC_W+:VC_W] = lo_vc_lk[PEER*VC_W+:VC_W];
          assign li_head_lk[LANE] = lo_head_lk[PEER];
          assign li_tail_lk[LANE] = lo_tail_lk[PEER];
          assign li_epoch_lk[LANE] = lo_epoch_lk[PEER];
          assign li_la_lk[LANE*NUM_PORTS+:NUM_PORTS] = lo_la_lk[PEER*NUM_PORTS+:NUM_PORTS];
          assign li_flit_lk[LANE*FLIT_W+:FLIT_W] = lo_flit_lk[PEER*FLIT_W+:FLIT_W];
          assign lo_credit[LANE*NUM_VC+:NUM_VC] = li_credit[PEER*NUM_VC+:NUM_VC];
        end else begin : g_edge
          assign li_valid_lk[LANE] = 1'b0;
          assign li_vc_lk[LANE*VC_W+:VC_W] = {VC_W{1'b0}};
          assign li_head_lk[LANE] = 1'b0;
          assign li_tail_lk[LANE] = 1'b0;
          assign li_epoch_lk[LANE] = 1'b0;
          assign li_la_lk[LANE*NUM_PORTS+:NUM_PORTS] = {NUM_PORTS{1'b0}};
          assign li_flit_lk[LANE*FLIT_W+:FLIT_W] = {FLIT_W{1'b0}};
          assign lo_credit[LANE*NUM_VC+:NUM_VC] = {NUM_VC{1'b0}};
        end
      end

      bn_tile #(
          .MESH_X (MESH_X),
          .MESH_Y (MESH_Y),
          .MESH_Z (MESH_Z),
          .NODE_ID(n)
      ) u_tile (
          .clk         (clk),
          .rst_n       (rs_rst_n),
          .run         (rs_run),
          .li_valid_lk (li_valid_lk[n*MESH_PORTS+:MESH_PORTS]),
          .li_vc_lk    (li_vc_lk[n*MESH_PORTS*VC_W+:MESH_PORTS*VC_W]),
          .li_head_lk  (li_head_lk[n*MESH_PORTS+:MESH_PORTS]),
          .li_tail_lk  (li_tail_lk[n*MESH_PORTS+:MESH_PORTS]),
          .li_epoch_lk (li_epoch_lk[n*MESH_PORTS+:MESH_PORTS]),
          .li_la_lk    (li_la_lk[n*MESH_PORTS*NUM_PORTS+:MESH_PORTS*NUM_PORTS]),
          .li_flit_lk  (li_flit_lk[n*MESH_PORTS*FLIT_W+:MESH_PORTS*FLIT_W]),
          .li_credit   (li_credit[n*MESH_PORTS*NUM_VC+:MESH_PORTS*NUM_VC]),
          .lo_valid_lk (lo_valid_lk[n*MESH_PORTS+:MESH_PORTS]),
          .lo_vc_lk    (lo_vc_lk[n*MESH_PORTS*VC_W+:MESH_PORTS*VC_W]),
          .lo_head_lk  (lo_head_lk[n*MESH_PORTS+:MESH_PORTS]),
          .lo_tail_lk  (lo_tail_lk[n*MESH_PORTS+:MESH_PORTS]),
          .lo_epoch_lk (lo_epoch_lk[n*MESH_PORTS+:MESH_PORTS]),
          .lo_la_lk    (lo_la_lk[n*MESH_PORTS*NUM_PORTS+:MESH_PORTS*NUM_PORTS]),
          .lo_flit_lk  (lo_flit_lk[n*MESH_PORTS*FLIT_W+:MESH_PORTS*FLIT_W]),
          .lo_credit   (lo_credit[n*MESH_PORTS*NUM_VC+:MESH_PORTS*NUM_VC]),
          .req_tx_valid(req_tx_valid[n]),
          .req_tx_ready(req_tx_ready[n]),
          .req_tx_dst  (req_tx_dst[n*NODE_W+:NODE_W]),
          .req_tx_tag  (req_tx_tag[n*TAG_W+:TAG_W]),
          .req_tx_addr (req_tx_addr[n*ADDR_W+:ADDR_W]),
          .req_rx_valid(req_rx_valid[n]),
          .req_rx_ready(req_rx_ready[n]),
          .req_rx_src  (req_rx_src[n*NODE_W+:NODE_W]),
          .req_rx_tag  (req_rx_tag[n*TAG_W+:TAG_W]),
          .req_rx_addr (req_rx_addr[n*ADDR_W+:ADDR_W]),
          .snp_tx_valid(snp_tx_valid[n]),
          .snp_tx_ready(snp_tx_ready[n]),
          .snp_tx_mask (snp_tx_mask[n*MASK_W+:MASK_W]),
          .snp_tx_tag  (snp_tx_tag[n*TAG_W+:TAG_W]),
          .snp_tx_addr (snp_tx_addr[n*ADDR_W+:ADDR_W]),
          .snp_rx_valid(snp_rx_valid[n]),
          .snp_rx_ready(snp_rx_ready[n]),
          .snp_rx_src  (snp_rx_src[n*NODE_W+:NODE_W]),
          .snp_rx_tag  (snp_rx_tag[n*TAG_W+:TAG_W]),
          .snp_rx_addr (snp_rx_addr[n*ADDR_W+:ADDR_W]),
          .rsp_tx_valid(rsp_tx_valid[n]),
          .rsp_tx_ready(rsp_tx_ready[n]),
          .rsp_tx_dst  (rsp_tx_dst[n*NODE_W+:NODE_W]),
          .rsp_tx_tag  (rsp_tx_tag[n*TAG_W+:TAG_W]),
          .rsp_tx_addr (rsp_tx_addr[n*ADDR_W+:ADDR_W]),
          .rsp_tx_line (rsp_tx_line[n]),
          .rsp_tx_data (rsp_tx_data[n*LINE_W+:LINE_W]),
          .rsp_rx_valid(rsp_rx_valid[n]),
          .rsp_rx_ready(rsp_rx_ready[n]),
          .rsp_rx_src  (rsp_rx_src[n*NODE_W+:NODE_W]),
          .rsp_rx_tag  (rsp_rx_tag[n*TAG_W+:TAG_W]),
          .rsp_rx_addr (rsp_rx_addr[n*ADDR_W+:ADDR_W]),
          .rsp_rx_line (rsp_rx_line[n]),
          .rsp_rx_data (rsp_rx_data[n*LINE_W+:LINE_W]),
          .bc_stop     (bc_stop[n]),
          .bc_load     (bc_load[n]),
          .bc_switch   (bc_switch[n]),
          .bc_sweep    (bc_sweep[n]),
          .bc_mode     (bc_mode[n*MODE_W+:MODE_W]),
          .bc_part     (bc_part[n*PART_W+:PART_W]),
          .bc_elev     (bc_elev[n*ELEV_W+:ELEV_W]),
          .tl_flag     (tl_flag[n]),
          .tl_rq_count (tl_rq_count[n*RQ_CNT_W+:RQ_CNT_W]),
          .tl_err      (tl_err[n*NUM_ERR+:NUM_ERR]),
          .tl_trav     (tl_trav[n*NUM_PORTS+:NUM_PORTS])
      );
    end
  endgenerate

endmodule
