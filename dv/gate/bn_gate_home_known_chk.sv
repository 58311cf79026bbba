module bn_gate_home_known_chk (
    input logic clk,
    input logic rst_n,
    input logic req_rx_ready,
    input logic rsp_rx_ready,
    input logic mem_rd_rsp_ready,
    input logic mem_wr_rsp_ready,
    input logic snp_tx_valid,
    input logic rsp_tx_valid,
    input logic mem_rd_req_valid,
    input logic mem_wr_req_valid,
    input logic pready,
    input logic pslverr
);

  wire [8:0] handshakes = {
    req_rx_ready,
    rsp_rx_ready,
    mem_rd_rsp_ready,
    mem_wr_rsp_ready,
    snp_tx_valid,
    rsp_tx_valid,
    mem_rd_req_valid,
    mem_wr_req_valid,
    pready
  };

  // E1 and E2 are the first two rising edges with rst_n high
  int release_edges = 0;
  bit reset_seen = 1'b0;
  bit started = 1'b0;
  int known_cycles = 0;
  int reset_cycles = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_edges <= 0;
    end else if (release_edges < 2) begin
      release_edges <= release_edges + 1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) reset_seen <= 1'b1;
    if (release_edges == 2) started <= 1'b1;
  end

  // a sample at an edge sees the cycle before it
  wire in_reset = reset_seen && release_edges < 2;
  wire running = started || release_edges == 2;

  a_low_in_reset :
  assert property (@(posedge clk) in_reset |-> handshakes === '0)
  else
    $error(
        "bn_gate_home_known_chk: a ready, a valid or pready is not low in reset: %b",
        $sampled(
            handshakes
        )
    );

  a_known_after_reset :
  assert property (@(posedge clk) running |-> !$isunknown({handshakes, pslverr}))
  else
    $error(
        "bn_gate_home_known_chk: a control output is unknown after reset: %b %b",
        $sampled(
            handshakes
        ),
        $sampled(
            pslverr
        )
    );

  always @(posedge clk) begin
    if (in_reset) reset_cycles <= reset_cycles + 1;
    if (running) known_cycles <= known_cycles + 1;
  end

  // a run that never left reset has checked nothing
  final begin
    $display("bn_gate_home_known_chk: %0d cycles in reset and %0d cycles after it checked",
             reset_cycles, known_cycles);
    if (reset_cycles == 0 || known_cycles == 0)
      $error("bn_gate_home_known_chk: the reset release was never seen");
  end

endmodule

bind bn_home bn_gate_home_known_chk u_gate_known_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .req_rx_ready    (req_rx_ready),
    .rsp_rx_ready    (rsp_rx_ready),
    .mem_rd_rsp_ready(mem_rd_rsp_ready),
    .mem_wr_rsp_ready(mem_wr_rsp_ready),
    .snp_tx_valid    (snp_tx_valid),
    .rsp_tx_valid    (rsp_tx_valid),
    .mem_rd_req_valid(mem_rd_req_valid),
    .mem_wr_req_valid(mem_wr_req_valid),
    .pready          (pready),
    .pslverr         (pslverr)
);
