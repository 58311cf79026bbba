module tb_d2d_ctl_bond #(
    parameter int LANES = 184
) (
    input logic clk,
    input logic [LANES-1:0] tx_lane,
    input logic [LANES-1:0] stuck0,
    input logic [LANES-1:0] stuck1,
    input logic [LANES-1:0] open_lane,
    input logic [LANES-1:0] short_and,
    input logic [LANES-1:0] short_or,
    input logic [LANES-1:0] flip,
    output logic [LANES-1:0] rx_lane
);

  logic [LANES-1:0] noise;

  // an open lane reads a fresh random value every cycle
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) noise[lane] <= 1'($urandom);
  end

  // a short of lane p with lane p + 1 is marked at p
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic value;
      value = tx_lane[lane];
      if (lane + 1 < LANES && short_and[lane]) value = tx_lane[lane] & tx_lane[lane+1];
      if (lane > 0 && short_and[lane-1]) value = tx_lane[lane-1] & tx_lane[lane];
      if (lane + 1 < LANES && short_or[lane]) value = tx_lane[lane] | tx_lane[lane+1];
      if (lane > 0 && short_or[lane-1]) value = tx_lane[lane-1] | tx_lane[lane];
      if (open_lane[lane]) value = noise[lane];
      if (stuck0[lane]) value = 1'b0;
      if (stuck1[lane]) value = 1'b1;
      rx_lane[lane] = value ^ flip[lane];
    end
  end

endmodule
