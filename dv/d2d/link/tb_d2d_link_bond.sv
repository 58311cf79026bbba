`timescale 1ns / 1ps

module tb_d2d_link_bond #(
    parameter int LANES = 184
) (
    input logic clk,
    input logic active,
    input logic [LANES-1:0] up_tx,
    output logic [LANES-1:0] up_rx,
    input logic [LANES-1:0] down_tx,
    output logic [LANES-1:0] down_rx
);

  // direction 0 carries the lower die's lanes up, direction 1 the upper die's down
  localparam int UP = 0;
  localparam int DOWN = 1;

  // one bit flipped in 1 of 'rate' cycles (0 for none), and a degrading lane in 1 of its own
  int rate[2];
  int degrade_lane[2];
  int degrade_rate[2];
  bit enable;

  // flips the receivers have sampled, per lane
  int flips[2][LANES];

  logic [LANES-1:0] flip_up;
  logic [LANES-1:0] flip_down;

  assign up_rx   = up_tx ^ flip_up;
  assign down_rx = down_tx ^ flip_down;

  initial begin
    enable = 1'b0;
    flip_up = '0;
    flip_down = '0;
    for (int dir = 0; dir < 2; dir++) begin
      rate[dir] = 0;
      degrade_lane[dir] = -1;
      degrade_rate[dir] = 0;
    end
    clear_tally();
  end

  // at most one flip per cycle and direction, so every corrupted frame has a single-bit error
  function automatic logic [LANES-1:0] draw(int dir);
    logic [LANES-1:0] bits = '0;
    if (!enable || !active) return bits;
    if (degrade_lane[dir] >= 0 && degrade_rate[dir] > 0 && $urandom % degrade_rate[dir] == 0) begin
      bits[degrade_lane[dir]] = 1'b1;
    end else if (rate[dir] > 0 && $urandom % rate[dir] == 0) begin
      bits[$urandom%LANES] = 1'b1;
    end
    return bits;
  endfunction

  always @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (flip_up[lane]) flips[UP][lane]++;
      if (flip_down[lane]) flips[DOWN][lane]++;
    end
    flip_up   <= draw(UP);
    flip_down <= draw(DOWN);
  end

  function automatic void clear_tally();
    for (int dir = 0; dir < 2; dir++) begin
      for (int lane = 0; lane < LANES; lane++) flips[dir][lane] = 0;
    end
  endfunction

  function automatic void set_rate(int dir, int one_in);
    rate[dir] = one_in;
  endfunction

  function automatic void set_degrade(int dir, int lane, int one_in);
    degrade_lane[dir] = lane;
    degrade_rate[dir] = one_in;
  endfunction

  function automatic void set_enable(bit on);
    enable = on;
  endfunction

  // flips on the lanes that carry a frame
  function automatic int flips_on(int dir, logic [LANES-1:0] used);
    int total = 0;
    for (int lane = 0; lane < LANES; lane++) if (used[lane]) total += flips[dir][lane];
    return total;
  endfunction

  function automatic int total_flips(int dir);
    int total = 0;
    for (int lane = 0; lane < LANES; lane++) total += flips[dir][lane];
    return total;
  endfunction

endmodule
