module tb_d2d_lanes;

  localparam int CLK_HALF = 5;

  logic clk;
  int   full_passed;
  int   full_failed;
  logic full_done;
  int   small_passed;
  int   small_failed;
  logic small_done;
  int   one_passed;
  int   one_failed;
  logic one_done;

  initial begin
    clk = 1'b0;
    forever #CLK_HALF clk = ~clk;
  end

  tb_d2d_lanes_bench #(
      .FLIT_W      (128),
      .SEQ_W       (6),
      .LANES       (184),
      .LANE_GROUPS (4),
      .GROUP_SPARES(2),
      .NAME        ("184 lanes")
  ) u_full (
      .clk   (clk),
      .passed(full_passed),
      .failed(full_failed),
      .done  (full_done)
  );

  tb_d2d_lanes_bench #(
      .FLIT_W      (8),
      .SEQ_W       (3),
      .LANES       (56),
      .LANE_GROUPS (2),
      .GROUP_SPARES(2),
      .NAME        ("56 lanes")
  ) u_small (
      .clk   (clk),
      .passed(small_passed),
      .failed(small_failed),
      .done  (small_done)
  );

  // one spare per group, the other size that the lane repair takes
  tb_d2d_lanes_bench #(
      .FLIT_W      (128),
      .SEQ_W       (6),
      .LANES       (92),
      .LANE_GROUPS (2),
      .GROUP_SPARES(1),
      .NAME        ("92 lanes, one spare")
  ) u_one (
      .clk   (clk),
      .passed(one_passed),
      .failed(one_failed),
      .done  (one_done)
  );

  initial begin
    int passed;
    int failed;
    wait (full_done === 1'b1 && small_done === 1'b1 && one_done === 1'b1);
    passed = full_passed + small_passed + one_passed;
    failed = full_failed + small_failed + one_failed;
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("tb_d2d_lanes: %0d checks failed", failed);
    $finish;
  end

endmodule
