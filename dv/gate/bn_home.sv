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

  // The netlist, renamed by the gate-level build, is synthesized at the default size. Its ports do
  // not change with the size, so a testbench of another size is refused here.
  if (SETS != 256 || WAYS != 8 || MAX_OUT != 2 || TT_ENTRIES != 32 || TT_BINV_KEEP != 8)
  begin : g_size
    initial
      $fatal(
          1,
          "bn_home: the netlist is built at the default size, not %0d %0d %0d %0d %0d",
          SETS,
          WAYS,
          MAX_OUT,
          TT_ENTRIES,
          TT_BINV_KEEP
      );
  end

  bn_home_netlist u_netlist (.*);

endmodule
