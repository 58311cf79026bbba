module tb_router;

  localparam int INTERIOR_NODE = 21;
  localparam int CORNER_NODE = 0;

  logic clk;
  logic start;
  logic interior_done;
  logic corner_done;
  int   interior_passed;
  int   interior_failed;
  int   corner_passed;
  int   corner_failed;
  int   interior_outside;
  int   corner_outside;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // an interior router and a corner router of the 4x4x4 mesh
  tb_router_env #(
      .NODE_ID(INTERIOR_NODE)
  ) u_interior (
      .clk(clk),
      .start(start),
      .done(interior_done),
      .tests_passed(interior_passed),
      .tests_failed(interior_failed),
      .errors_outside(interior_outside)
  );

  tb_router_env #(
      .NODE_ID(CORNER_NODE)
  ) u_corner (
      .clk(clk),
      .start(start),
      .done(corner_done),
      .tests_passed(corner_passed),
      .tests_failed(corner_failed),
      .errors_outside(corner_outside)
  );

  // An error printed outside any test, such as one from a monitor while the other router is
  // still running, counts as one more failed test of its router.
  function automatic int outside_failures();
    int count = 0;
    if (interior_outside != 0) begin
      $display("node %0d outside a test: FAIL (%0d errors)", INTERIOR_NODE, interior_outside);
      count++;
    end
    if (corner_outside != 0) begin
      $display("node %0d outside a test: FAIL (%0d errors)", CORNER_NODE, corner_outside);
      count++;
    end
    return count;
  endfunction

  initial begin
    int failed;
    start = 1'b0;
    repeat (5) @(posedge clk);
    start = 1'b1;
    wait (interior_done && corner_done);
    failed = interior_failed + corner_failed + outside_failures();
    $display("%0d passed, %0d failed", interior_passed + corner_passed, failed);
    if (failed != 0) $fatal(1, "router tests failed");
    $finish;
  end

  // a hang fails the run
  initial begin
    int failed;
    #5000000;
    failed = interior_failed + corner_failed + outside_failures() + 1;
    $display("%0d passed, %0d failed", interior_passed + corner_passed, failed);
    $fatal(1, "router tests timed out");
  end

endmodule
