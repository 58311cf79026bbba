module bn_gate_known_chk #(
    parameter int NODES = 64
) (
    input logic clk,
    input logic rst_n,
    input logic [NODES-1:0] req_tx_ready,
    input logic [NODES-1:0] snp_tx_ready,
    input logic [NODES-1:0] rsp_tx_ready,
    input logic [NODES-1:0] req_rx_valid,
    input logic [NODES-1:0] snp_rx_valid,
    input logic [NODES-1:0] rsp_rx_valid,
    input logic pready,
    input logic pslverr
);

  wire [6*NODES:0] handshakes = {
    req_tx_ready, snp_tx_ready, rsp_tx_ready, req_rx_valid, snp_rx_valid, rsp_rx_valid, pready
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
        "bn_gate_known_chk: a ready, a receive valid or pready is not low in reset: %b", handshakes
    );

  a_known_after_reset :
  assert property (@(posedge clk) running |-> !$isunknown({handshakes, pslverr}))
  else
    $error(
        "bn_gate_known_chk: a control output is unknown after reset: %b %b", handshakes, pslverr
    );

  always @(posedge clk) begin
    if (in_reset) reset_cycles <= reset_cycles + 1;
    if (running) known_cycles <= known_cycles + 1;
  end

  // a run that never left reset has checked nothing
  final begin
    $display("bn_gate_known_chk: %0d cycles in reset and %0d cycles after it checked",
             reset_cycles, known_cycles);
    if (reset_cycles == 0 || known_cycles == 0)
      $error("bn_gate_known_chk: the reset release was never seen");
  end

endmodule

bind tb_top bn_gate_known_chk #(
    .NODES(NODES)
) u_gate_known_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .req_tx_ready(req_tx_ready),
    .snp_tx_ready(snp_tx_ready),
    .rsp_tx_ready(rsp_tx_ready),
    .req_rx_valid(req_rx_valid),
    .snp_rx_valid(snp_rx_valid),
    .rsp_rx_valid(rsp_rx_valid),
    .pready      (pready),
    .pslverr     (pslverr)
);
