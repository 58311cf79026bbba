module bn_home_agents #(
    parameter int SETS = 256,
    parameter int WAYS = 8,
    parameter int MAX_OUT = 2,
    parameter int NODES = 64,
    parameter int HOMES = 1,
    parameter int HOME_NODES[HOMES] = '{45}
) (
    input var bn_home_ref_pkg::bn_home_ref models[HOMES],
    input logic clk,
    input logic rst_n,

    input logic [HOMES-1:0] psel,
    input logic penable,
    input logic pwrite,
    input logic [11:0] paddr,
    input logic [31:0] pwdata,
    output logic [HOMES*32-1:0] prdata,
    output logic [HOMES-1:0] pready,
    output logic [HOMES-1:0] pslverr,

    output logic [NODES-1:0] req_tx_valid,
    input logic [NODES-1:0] req_tx_ready,
    output logic [NODES*6-1:0] req_tx_dst,
    output logic [NODES*8-1:0] req_tx_tag,
    output logic [NODES*40-1:0] req_tx_addr,
    input logic [NODES-1:0] req_rx_valid,
    output logic [NODES-1:0] req_rx_ready,
    input logic [NODES*6-1:0] req_rx_src,
    input logic [NODES*8-1:0] req_rx_tag,
    input logic [NODES*40-1:0] req_rx_addr,

    output logic [NODES-1:0] snp_tx_valid,
    input logic [NODES-1:0] snp_tx_ready,
    output logic [NODES*64-1:0] snp_tx_mask,
    output logic [NODES*8-1:0] snp_tx_tag,
    output logic [NODES*40-1:0] snp_tx_addr,
    input logic [NODES-1:0] snp_rx_valid,
    output logic [NODES-1:0] snp_rx_ready,
    input logic [NODES*6-1:0] snp_rx_src,
    input logic [NODES*8-1:0] snp_rx_tag,
    input logic [NODES*40-1:0] snp_rx_addr,

    output logic [NODES-1:0] rsp_tx_valid,
    input logic [NODES-1:0] rsp_tx_ready,
    output logic [NODES*6-1:0] rsp_tx_dst,
    output logic [NODES*8-1:0] rsp_tx_tag,
    output logic [NODES*40-1:0] rsp_tx_addr,
    output logic [NODES-1:0] rsp_tx_line,
    output logic [NODES*512-1:0] rsp_tx_data,
    input logic [NODES-1:0] rsp_rx_valid,
    output logic [NODES-1:0] rsp_rx_ready,
    input logic [NODES*6-1:0] rsp_rx_src,
    input logic [NODES*8-1:0] rsp_rx_tag,
    input logic [NODES*40-1:0] rsp_rx_addr,
    input logic [NODES-1:0] rsp_rx_line,
    input logic [NODES*512-1:0] rsp_rx_data,

    output logic [HOMES*64-1:0] release_edge,
    output logic [HOMES*64-1:0] rules_broken
);

  function automatic bit [NODES-1:0] home_mask();
    bit [NODES-1:0] mask = '0;
    foreach (HOME_NODES[h]) mask[HOME_NODES[h]] = 1'b1;
    return mask;
  endfunction

  localparam bit [NODES-1:0] HOME_MASK = home_mask();

  // homes, each with its memory and its port monitor
  for (genvar h = 0; h < HOMES; h++) begin : home
    localparam int NODE = HOME_NODES[h];

    logic mem_rd_req_valid;
    logic mem_rd_req_ready;
    logic [39:0] mem_rd_req_addr;
    logic [4:0] mem_rd_req_id;
    logic mem_rd_rsp_valid;
    logic mem_rd_rsp_ready;
    logic [4:0] mem_rd_rsp_id;
    logic [511:0] mem_rd_rsp_data;
    logic mem_wr_req_valid;
    logic mem_wr_req_ready;
    logic [39:0] mem_wr_req_addr;
    logic [4:0] mem_wr_req_id;
    logic [511:0] mem_wr_req_data;
    logic mem_wr_rsp_valid;
    logic mem_wr_rsp_ready;
    logic [4:0] mem_wr_rsp_id;

    bn_home #(
        .SETS(SETS),
        .WAYS(WAYS),
        .MAX_OUT(MAX_OUT)
    ) dut (
        .clk(clk),
        .rst_n(rst_n),
        .psel(psel[h]),
        .penable(penable),
        .pwrite(pwrite),
        .paddr(paddr),
        .pwdata(pwdata),
        .prdata(prdata[h*32+:32]),
        .pready(pready[h]),
        .pslverr(pslverr[h]),
        .req_rx_valid(req_rx_valid[NODE]),
        .req_rx_ready(req_rx_ready[NODE]),
        .req_rx_src(req_rx_src[NODE*6+:6]),
        .req_rx_tag(req_rx_tag[NODE*8+:8]),
        .req_rx_addr(req_rx_addr[NODE*40+:40]),
        .snp_tx_valid(snp_tx_valid[NODE]),
        .snp_tx_ready(snp_tx_ready[NODE]),
        .snp_tx_mask(snp_tx_mask[NODE*64+:64]),
        .snp_tx_tag(snp_tx_tag[NODE*8+:8]),
        .snp_tx_addr(snp_tx_addr[NODE*40+:40]),
        .rsp_tx_valid(rsp_tx_valid[NODE]),
        .rsp_tx_ready(rsp_tx_ready[NODE]),
        .rsp_tx_dst(rsp_tx_dst[NODE*6+:6]),
        .rsp_tx_tag(rsp_tx_tag[NODE*8+:8]),
        .rsp_tx_addr(rsp_tx_addr[NODE*40+:40]),
        .rsp_tx_line(rsp_tx_line[NODE]),
        .rsp_tx_data(rsp_tx_data[NODE*512+:512]),
        .rsp_rx_valid(rsp_rx_valid[NODE]),
        .rsp_rx_ready(rsp_rx_ready[NODE]),
        .rsp_rx_src(rsp_rx_src[NODE*6+:6]),
        .rsp_rx_tag(rsp_rx_tag[NODE*8+:8]),
        .rsp_rx_addr(rsp_rx_addr[NODE*40+:40]),
        .rsp_rx_line(rsp_rx_line[NODE]),
        .rsp_rx_data(rsp_rx_data[NODE*512+:512]),
        .mem_rd_req_valid(mem_rd_req_valid),
        .mem_rd_req_ready(mem_rd_req_ready),
        .mem_rd_req_addr(mem_rd_req_addr),
        .mem_rd_req_id(mem_rd_req_id),
        .mem_rd_rsp_valid(mem_rd_rsp_valid),
        .mem_rd_rsp_ready(mem_rd_rsp_ready),
        .mem_rd_rsp_id(mem_rd_rsp_id),
        .mem_rd_rsp_data(mem_rd_rsp_data),
        .mem_wr_req_valid(mem_wr_req_valid),
        .mem_wr_req_ready(mem_wr_req_ready),
        .mem_wr_req_addr(mem_wr_req_addr),
        .mem_wr_req_id(mem_wr_req_id),
        .mem_wr_req_data(mem_wr_req_data),
        .mem_wr_rsp_valid(mem_wr_rsp_valid),
        .mem_wr_rsp_ready(mem_wr_rsp_ready),
        .mem_wr_rsp_id(mem_wr_rsp_id)
    );

    bn_home_mem_bfm mem (
        .home(NODE),
        .clk(clk),
        .rst_n(rst_n),
        .mem_rd_req_valid(mem_rd_req_valid),
        .mem_rd_req_ready(mem_rd_req_ready),
        .mem_rd_req_addr(mem_rd_req_addr),
        .mem_rd_req_id(mem_rd_req_id),
        .mem_rd_rsp_valid(mem_rd_rsp_valid),
        .mem_rd_rsp_ready(mem_rd_rsp_ready),
        .mem_rd_rsp_id(mem_rd_rsp_id),
        .mem_rd_rsp_data(mem_rd_rsp_data),
        .mem_wr_req_valid(mem_wr_req_valid),
        .mem_wr_req_ready(mem_wr_req_ready),
        .mem_wr_req_addr(mem_wr_req_addr),
        .mem_wr_req_id(mem_wr_req_id),
        .mem_wr_req_data(mem_wr_req_data),
        .mem_wr_rsp_valid(mem_wr_rsp_valid),
        .mem_wr_rsp_ready(mem_wr_rsp_ready),
        .mem_wr_rsp_id(mem_wr_rsp_id)
    );

    bn_home_monitor monitor (
        .home(NODE),
        .model(models[h]),
        .clk(clk),
        .rst_n(rst_n),
        .psel(psel[h]),
        .penable(penable),
        .pwrite(pwrite),
        .paddr(paddr),
        .pwdata(pwdata),
        .prdata(prdata[h*32+:32]),
        .pready(pready[h]),
        .pslverr(pslverr[h]),
        .req_rx_valid(req_rx_valid[NODE]),
        .req_rx_ready(req_rx_ready[NODE]),
        .req_rx_src(req_rx_src[NODE*6+:6]),
        .req_rx_tag(req_rx_tag[NODE*8+:8]),
        .req_rx_addr(req_rx_addr[NODE*40+:40]),
        .snp_tx_valid(snp_tx_valid[NODE]),
        .snp_tx_ready(snp_tx_ready[NODE]),
        .snp_tx_mask(snp_tx_mask[NODE*64+:64]),
        .snp_tx_tag(snp_tx_tag[NODE*8+:8]),
        .snp_tx_addr(snp_tx_addr[NODE*40+:40]),
        .rsp_tx_valid(rsp_tx_valid[NODE]),
        .rsp_tx_ready(rsp_tx_ready[NODE]),
        .rsp_tx_dst(rsp_tx_dst[NODE*6+:6]),
        .rsp_tx_tag(rsp_tx_tag[NODE*8+:8]),
        .rsp_tx_addr(rsp_tx_addr[NODE*40+:40]),
        .rsp_tx_line(rsp_tx_line[NODE]),
        .rsp_tx_data(rsp_tx_data[NODE*512+:512]),
        .rsp_rx_valid(rsp_rx_valid[NODE]),
        .rsp_rx_ready(rsp_rx_ready[NODE]),
        .rsp_rx_src(rsp_rx_src[NODE*6+:6]),
        .rsp_rx_tag(rsp_rx_tag[NODE*8+:8]),
        .rsp_rx_addr(rsp_rx_addr[NODE*40+:40]),
        .rsp_rx_line(rsp_rx_line[NODE]),
        .rsp_rx_data(rsp_rx_data[NODE*512+:512]),
        .mem_rd_req_valid(mem_rd_req_valid),
        .mem_rd_req_ready(mem_rd_req_ready),
        .mem_rd_req_addr(mem_rd_req_addr),
        .mem_rd_req_id(mem_rd_req_id),
        .mem_rd_rsp_valid(mem_rd_rsp_valid),
        .mem_rd_rsp_ready(mem_rd_rsp_ready),
        .mem_rd_rsp_id(mem_rd_rsp_id),
        .mem_rd_rsp_data(mem_rd_rsp_data),
        .mem_wr_req_valid(mem_wr_req_valid),
        .mem_wr_req_ready(mem_wr_req_ready),
        .mem_wr_req_addr(mem_wr_req_addr),
        .mem_wr_req_id(mem_wr_req_id),
        .mem_wr_req_data(mem_wr_req_data),
        .mem_wr_rsp_valid(mem_wr_rsp_valid),
        .mem_wr_rsp_ready(mem_wr_rsp_ready),
        .mem_wr_rsp_id(mem_wr_rsp_id),
        .release_edge(release_edge[h*64+:64]),
        .rules_broken(rules_broken[h*64+:64])
    );

    // the home never sends REQ and never receives SNP
    assign req_tx_valid[NODE] = 1'b0;
    assign req_tx_dst[NODE*6+:6] = '0;
    assign req_tx_tag[NODE*8+:8] = '0;
    assign req_tx_addr[NODE*40+:40] = '0;
    assign snp_rx_ready[NODE] = 1'b1;
  end

  // a cache on every other node
  for (genvar n = 0; n < NODES; n++) begin : node
    if (!HOME_MASK[n]) begin : cache
      bn_home_cache_bfm bfm (
          .node(n),
          .clk(clk),
          .rst_n(rst_n),
          .req_tx_valid(req_tx_valid[n]),
          .req_tx_ready(req_tx_ready[n]),
          .req_tx_dst(req_tx_dst[n*6+:6]),
          .req_tx_tag(req_tx_tag[n*8+:8]),
          .req_tx_addr(req_tx_addr[n*40+:40]),
          .snp_rx_valid(snp_rx_valid[n]),
          .snp_rx_ready(snp_rx_ready[n]),
          .snp_rx_src(snp_rx_src[n*6+:6]),
          .snp_rx_tag(snp_rx_tag[n*8+:8]),
          .snp_rx_addr(snp_rx_addr[n*40+:40]),
          .rsp_tx_valid(rsp_tx_valid[n]),
          .rsp_tx_ready(rsp_tx_ready[n]),
          .rsp_tx_dst(rsp_tx_dst[n*6+:6]),
          .rsp_tx_tag(rsp_tx_tag[n*8+:8]),
          .rsp_tx_addr(rsp_tx_addr[n*40+:40]),
          .rsp_tx_line(rsp_tx_line[n]),
          .rsp_tx_data(rsp_tx_data[n*512+:512]),
          .rsp_rx_valid(rsp_rx_valid[n]),
          .rsp_rx_ready(rsp_rx_ready[n]),
          .rsp_rx_src(rsp_rx_src[n*6+:6]),
          .rsp_rx_tag(rsp_rx_tag[n*8+:8]),
          .rsp_rx_addr(rsp_rx_addr[n*40+:40]),
          .rsp_rx_line(rsp_rx_line[n]),
          .rsp_rx_data(rsp_rx_data[n*512+:512])
      );

      // a cache never receives REQ and never sends SNP
      assign req_rx_ready[n] = 1'b1;
      assign snp_tx_valid[n] = 1'b0;
      assign snp_tx_mask[n*64+:64] = '0;
      assign snp_tx_tag[n*8+:8] = '0;
      assign snp_tx_addr[n*40+:40] = '0;
    end
  end

endmodule
