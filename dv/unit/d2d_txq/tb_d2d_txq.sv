module tb_d2d_txq;

  localparam int CLK_HALF = 5;

  logic clk;
  int   full_passed;
  int   full_failed;
  logic full_done;
  int   small_passed;
  int   small_failed;
  logic small_done;

  initial begin
    clk = 1'b0;
    forever #CLK_HALF clk = ~clk;
  end

  tb_d2d_txq_bench #(
      .FLIT_W   (128),
      .TXQ_DEPTH(64),
      .NAME     ("64x141")
  ) u_full (
      .clk   (clk),
      .passed(full_passed),
      .failed(full_failed),
      .done  (full_done)
  );

  // eight entries in flops fill and wrap far more often
  tb_d2d_txq_bench #(
      .FLIT_W   (8),
      .TXQ_DEPTH(8),
      .NAME     ("8x21")
  ) u_small (
      .clk   (clk),
      .passed(small_passed),
      .failed(small_failed),
      .done  (small_done)
  );

  initial begin
    wait (full_done === 1'b1 && small_done === 1'b1);
    $display("%0d passed, %0d failed", full_passed + small_passed, full_failed + small_failed);
    if (full_failed + small_failed != 0)
      $error("tb_d2d_txq: %0d checks failed", full_failed + small_failed);
    $finish;
  end

endmodule
