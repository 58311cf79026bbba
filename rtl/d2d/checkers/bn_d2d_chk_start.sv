module bn_d2d_chk_start (
    input  logic clk,
    input  logic rst_n,
    output logic started
);

  // A random start leaves the reset synchronizer at any value, and disable iff reads the reset
  // after the edge, so the checks start at the edge after the first one in reset.
  logic reset_edge_seen;

  initial begin
    reset_edge_seen = 1'b0;
    started = 1'b0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) reset_edge_seen <= 1'b1;
  end

  always @(posedge clk) begin
    started <= started | reset_edge_seen;
  end

endmodule
