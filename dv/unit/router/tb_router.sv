module tb_router;

  logic clk;
  logic start;
  logic interior_done;
  logic corner_done;
  int   interior_passed;
  int   interior_failed;
  int   corner_passed;
  int   corner_failed;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // an interior router and a corner router of the 4x4x4 mesh
  tb_router_env #(
      .NODE_ID(21)
  ) u_interior (
      .clk(clk),
      .start(start),
      .done(interior_done),
      .tests_passed(interior_passed),
      .tests_failed(interior_failed)
  );

  tb_router_env #(
      .NODE_ID(0)
  ) u_corner (
      .clk(clk),
      .start(start),
      .done(corner_done),
      .tests_passed(corner_passed),
      .tests_failed(corner_failed)
  );

  initial begin
    start = 1'b0;
    repeat (5) @(posedge clk);
    start = 1'b1;
    wait (interior_done && corner_done);
    $display("%0d passed, %0d failed", interior_passed + corner_passed,
             interior_failed + corner_failed);
    if (interior_failed + corner_failed != 0) $fatal(1, "router tests failed");
    $finish;
  end

  // a hang fails the run
  initial begin
    #5000000;
    $display("%0d passed, %0d failed", interior_passed + corner_passed,
             interior_failed + corner_failed + 1);
    $fatal(1, "router tests timed out");
  end

endmodule
