module tb_d2d_ctl;

  localparam int CYCLE_LIMIT = 400000;

  tb_d2d_ctl_bench #(
      .FLIT_W        (8),
      .SEQ_W         (3),
      .LANES         (56),
      .LANE_GROUPS   (2),
      .GROUP_SPARES  (2),
      .PATTERN_CYCLES(16),
      .FULL          (0),
      .TRAIN_TIMEOUT (400),
      .TRAIN_ATTEMPTS(3),
      .BACKOFF_CYCLES(200),
      .TRAIN_ARM     (8),
      .NAME          ("small")
  ) u_small ();

  // default size with the reset values of the timer registers
  tb_d2d_ctl_bench #(
      .FLIT_W        (128),
      .SEQ_W         (6),
      .LANES         (184),
      .LANE_GROUPS   (4),
      .GROUP_SPARES  (2),
      .PATTERN_CYCLES(128),
      .FULL          (1),
      .TRAIN_TIMEOUT (1024),
      .TRAIN_ATTEMPTS(4),
      .BACKOFF_CYCLES(4096),
      .TRAIN_ARM     (16),
      .NAME          ("default")
  ) u_default ();

  initial begin
    int passed;
    int failed;
    fork
      wait (u_small.done && u_default.done);
      begin
        wait (u_small.now > CYCLE_LIMIT || u_default.now > CYCLE_LIMIT);
        $error("cycle limit reached: small done %0d, default done %0d", u_small.done,
               u_default.done);
      end
    join_any
    passed = u_small.passed + u_default.passed;
    failed = u_small.failed + u_default.failed;
    if (!(u_small.done && u_default.done)) failed++;
    if (failed != 0) $fatal(1, "%0d passed, %0d failed", passed, failed);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
