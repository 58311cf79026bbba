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
  input psel;
  input penable;
  input pwrite;
  input [APB_ADDR_W-1:0] paddr;
  input [APB_DATA_W-1:0] pwdata;
  output [APB_DATA_W-1:0] prdata;
  output pready;
  output pslverr;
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

  // the netlist, renamed by the gate-level build, has its mesh size built in, and the implicit
  // connections refuse a testbench of another size
  bn_noc_netlist u_netlist (.*);

endmodule
