module bn_gate_d2d_known_chk #(
    parameter int LANES = 184
) (
    input logic clk,
    input logic rst_n,
    input logic [LANES-1:0] tx_lane,
    input logic fo_valid,
    input logic [7:0] co_credit,
    input logic pready,
    input logic pslverr,
    input logic st_link_up,
    input logic st_link_down,
    input logic [1:0] st_epoch_held
);

  wire [13:0] ports_low = {fo_valid, co_credit, st_link_up, st_link_down, st_epoch_held, pready};
  wire [LANES+13:0] held_low = {tx_lane, ports_low};

  // A1, A2 and A3 are the first three rising edges with rst_n low, E1 and E2 the first two with it
  // high again. The ports are low from A2 and the lanes from A3 until E2.
  int low_edges = 0;
  int release_edges = 0;
  bit started = 1'b0;
  int known_cycles = 0;
  int reset_cycles = 0;

  always @(negedge rst_n) low_edges <= 0;

  always @(posedge clk) begin
    if (!rst_n && low_edges < 3) low_edges <= low_edges + 1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_edges <= 0;
    end else if (release_edges < 2) begin
      release_edges <= release_edges + 1;
    end
  end

  always @(posedge clk) begin
    if (release_edges == 2) started <= 1'b1;
  end

  // a sample at an edge sees the cycle before it
  wire in_reset = low_edges >= 2 && release_edges < 2;
  wire lanes_in_reset = low_edges >= 3 && release_edges < 2;
  wire running = started || release_edges == 2;

  a_low_in_reset :
  assert property (@(posedge clk) in_reset |-> ports_low === '0)
  else $error("bn_gate_d2d_known_chk: an output is not low in reset: %h", $sampled(ports_low));

  a_lanes_low_in_reset :
  assert property (@(posedge clk) lanes_in_reset |-> tx_lane === '0)
  else $error("bn_gate_d2d_known_chk: a lane is not low in reset: %h", $sampled(tx_lane));

  a_known_after_reset :
  assert property (@(posedge clk) running |-> !$isunknown({held_low, pslverr}))
  else
    $error(
        "bn_gate_d2d_known_chk: a control output is unknown after reset: %h %b",
        $sampled(
            held_low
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
    $display("bn_gate_d2d_known_chk: %0d cycles in reset and %0d cycles after it checked",
             reset_cycles, known_cycles);
    if (reset_cycles == 0 || known_cycles == 0)
      $error("bn_gate_d2d_known_chk: the reset release was never seen");
  end

endmodule

bind bn_d2d bn_gate_d2d_known_chk #(
    .LANES(LANES)
) u_gate_known_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .tx_lane      (tx_lane),
    .fo_valid     (fo_valid),
    .co_credit    (co_credit),
    .pready       (pready),
    .pslverr      (pslverr),
    .st_link_up   (st_link_up),
    .st_link_down (st_link_down),
    .st_epoch_held(st_epoch_held)
);
