module tb_input_unit;

  localparam int NUM_BENCHES = 3;
  localparam int TIMEOUT_CYCLES = 200_000;

  logic clk;
  logic [NUM_BENCHES-1:0] done;
  int passed[NUM_BENCHES];
  int failed[NUM_BENCHES];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // one bench per buffer layout: Local, a horizontal port and Up
  tb_input_unit_port #(
      .PORT_ID(0)
  ) u_local (
      .clk(clk),
      .done(done[0]),
      .passed(passed[0]),
      .failed(failed[0])
  );

  tb_input_unit_port #(
      .PORT_ID(1)
  ) u_east (
      .clk(clk),
      .done(done[1]),
      .passed(passed[1]),
      .failed(failed[1])
  );

  tb_input_unit_port #(
      .PORT_ID(5)
  ) u_up (
      .clk(clk),
      .done(done[2]),
      .passed(passed[2]),
      .failed(failed[2])
  );

  task automatic finish(input int extra_failed);
    int total_passed;
    int total_failed;

    total_passed = 0;
    total_failed = extra_failed;
    for (int bench = 0; bench < NUM_BENCHES; bench++) begin
      total_passed += passed[bench];
      total_failed += failed[bench];
    end
    $display("%0d passed, %0d failed", total_passed, total_failed);
    if (total_failed != 0) $fatal(1, "tb_input_unit: %0d checks failed", total_failed);
    $finish;
  endtask

  initial begin
    wait (&done);
    finish(0);
  end

  initial begin
    repeat (TIMEOUT_CYCLES) @(posedge clk);
    $display("tb_input_unit: timeout with benches done %b", done);
    finish(1);
  end

endmodule
