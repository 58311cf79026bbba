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

  wire [LANES+13:0] held_low = {
    tx_lane, fo_valid, co_credit, st_link_up, st_link_down, st_epoch_held, pready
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
  assert property (@(posedge clk) in_reset |-> held_low === '0)
  else $error("bn_gate_d2d_known_chk: an output is not low in reset: %h", $sampled(held_low));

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
