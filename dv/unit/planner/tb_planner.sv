module tb_planner;

  logic clk;
  logic rst_n;
  logic start;
  logic big_done;
  logic small_done;
  int   big_passed;
  int   big_failed;
  int   small_passed;
  int   small_failed;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  planner_bench #(
      .MESH_X(4),
      .MESH_Y(4),
      .MESH_Z(4)
  ) u_big (
      .clk   (clk),
      .rst_n (rst_n),
      .start (start),
      .done  (big_done),
      .passed(big_passed),
      .failed(big_failed)
  );

  planner_bench #(
      .MESH_X(2),
      .MESH_Y(2),
      .MESH_Z(2)
  ) u_small (
      .clk   (clk),
      .rst_n (rst_n),
      .start (start),
      .done  (small_done),
      .passed(small_passed),
      .failed(small_failed)
  );

  initial begin
    int passed;
    int failed;
    rst_n = 1'b0;
    start = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    start = 1'b1;
    wait (big_done && small_done);
    passed = big_passed + small_passed;
    failed = big_failed + small_failed;
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "planner test failed");
    $finish;
  end

  initial begin
    repeat (100000) @(posedge clk);
    $fatal(1, "planner test timed out");
  end

endmodule
