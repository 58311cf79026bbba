module tb_d2d_replay;

  localparam int CLK_HALF = 5;
  localparam int BENCHES = 3;

  logic clk;

  initial begin
    clk = 1'b0;
    forever #CLK_HALF clk = ~clk;
  end

  logic [BENCHES-1:0] done;
  int passed[BENCHES];
  int failed[BENCHES];

  // the small size of the proofs
  tb_d2d_replay_bench #(
      .FLIT_W      (8),
      .SEQ_W       (3),
      .LANES       (56),
      .LANE_GROUPS (2),
      .GROUP_SPARES(2),
      .REPLAY_DEPTH(4),
      .NAME        ("small")
  ) u_small (
      .clk   (clk),
      .done  (done[0]),
      .passed(passed[0]),
      .failed(failed[0])
  );

  // default link and lanes with a replay buffer small enough for flops
  tb_d2d_replay_bench #(
      .FLIT_W      (128),
      .SEQ_W       (5),
      .LANES       (184),
      .LANE_GROUPS (4),
      .GROUP_SPARES(2),
      .REPLAY_DEPTH(16),
      .NAME        ("flops")
  ) u_flops (
      .clk   (clk),
      .done  (done[1]),
      .passed(passed[1]),
      .failed(failed[1])
  );

  // default size, with the replay buffer in RAM macros
  tb_d2d_replay_bench #(
      .FLIT_W      (128),
      .SEQ_W       (6),
      .LANES       (184),
      .LANE_GROUPS (4),
      .GROUP_SPARES(2),
      .REPLAY_DEPTH(32),
      .NAME        ("default")
  ) u_default (
      .clk   (clk),
      .done  (done[2]),
      .passed(passed[2]),
      .failed(failed[2])
  );

  initial begin
    int total_passed;
    int total_failed;
    wait (&done);
    total_passed = 0;
    total_failed = 0;
    for (int i = 0; i < BENCHES; i++) begin
      total_passed += passed[i];
      total_failed += failed[i];
    end
    if (total_failed != 0) $fatal(1, "%0d passed, %0d failed", total_passed, total_failed);
    $display("%0d passed, %0d failed", total_passed, total_failed);
    $finish;
  end

  initial begin
    #(CLK_HALF * 2 * 200000);
    $fatal(1, "tb_d2d_replay: no end after 200000 cycles");
  end

endmodule
