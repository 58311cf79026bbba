module bn_ni_cov #(
    parameter int NODE_ID = 0
) (
    input logic clk,
    input logic rst_n,

    input logic req_tx_valid,
    input logic req_tx_ready,
    input logic snp_tx_valid,
    input logic snp_tx_ready,
    input logic rsp_tx_valid,
    input logic rsp_tx_ready,
    input logic req_rx_valid,
    input logic req_rx_ready,
    input logic snp_rx_valid,
    input logic snp_rx_ready,
    input logic rsp_rx_valid,
    input logic rsp_rx_ready,

    input logic recycle_full,
    input logic req_eject_full,
    input logic snp1_eject_full,
    input logic snp2_eject_full,
    input logic rsp_eject_full
);

  // sends and receipts at this node
  c_req_sent :
  cover property (@(posedge clk) disable iff (!rst_n) req_tx_valid && req_tx_ready);
  c_snp_sent :
  cover property (@(posedge clk) disable iff (!rst_n) snp_tx_valid && snp_tx_ready);
  c_rsp_sent :
  cover property (@(posedge clk) disable iff (!rst_n) rsp_tx_valid && rsp_tx_ready);
  c_req_received :
  cover property (@(posedge clk) disable iff (!rst_n) req_rx_valid && req_rx_ready);
  c_snp_received :
  cover property (@(posedge clk) disable iff (!rst_n) snp_rx_valid && snp_rx_ready);
  c_rsp_received :
  cover property (@(posedge clk) disable iff (!rst_n) rsp_rx_valid && rsp_rx_ready);

  // full queues
  c_recycle_full :
  cover property (@(posedge clk) disable iff (!rst_n) recycle_full);
  c_req_eject_full :
  cover property (@(posedge clk) disable iff (!rst_n) req_eject_full);
  c_snp1_eject_full :
  cover property (@(posedge clk) disable iff (!rst_n) snp1_eject_full);
  c_snp2_eject_full :
  cover property (@(posedge clk) disable iff (!rst_n) snp2_eject_full);
  c_rsp_eject_full :
  cover property (@(posedge clk) disable iff (!rst_n) rsp_eject_full);

endmodule

bind bn_ni bn_ni_cov #(
    .NODE_ID(NODE_ID)
) u_bn_ni_cov (
    .clk            (clk),
    .rst_n          (rst_n),
    .req_tx_valid   (req_tx_valid),
    .req_tx_ready   (req_tx_ready),
    .snp_tx_valid   (snp_tx_valid),
    .snp_tx_ready   (snp_tx_ready),
    .rsp_tx_valid   (rsp_tx_valid),
    .rsp_tx_ready   (rsp_tx_ready),
    .req_rx_valid   (req_rx_valid),
    .req_rx_ready   (req_rx_ready),
    .snp_rx_valid   (snp_rx_valid),
    .snp_rx_ready   (snp_rx_ready),
    .rsp_rx_valid   (rsp_rx_valid),
    .rsp_rx_ready   (rsp_rx_ready),
    .recycle_full   (ni_rq_full),
    .req_eject_full (ni_req_count == EJ_DEPTH),
    .snp1_eject_full(ni_snp1_count == EJ_DEPTH),
    .snp2_eject_full(ni_snp2_count == EJ_DEPTH),
    .rsp_eject_full (ni_rsp_count == EJ_DEPTH_RSP)
);
