// zero-load latency, flit in to flit out and credit in to credit out, in both directions
task automatic test_latency();  /*verilator no_inline_task*/
  longint flit_worst = 0;
  longint credit_worst = 0;

  start_link("latency: bring-up");
  credit_mode(SIDE_A, CREDIT_AT_ONCE);
  credit_mode(SIDE_B, CREDIT_AT_ONCE);
  for (int i = 0; i < 32; i++) begin
    int s = i % 2;
    streams[s].clear_latency();
    between_edges();
    ports[s].add_packet(i % NUM_VC, 1, i % 2);
    wait_cycles(60);
    check(streams[s].latency_last >= 0 && streams[s].credit_latency_last >= 0, $sformatf(
          "latency: flit %0d and its credit arrived", i));
    if (streams[s].latency_last > flit_worst) flit_worst = streams[s].latency_last;
    if (streams[s].credit_latency_last > credit_worst)
      credit_worst = streams[s].credit_latency_last;
  end
  check_figure("latency_flit_in_to_flit_out_cycles", flit_worst, 4, 1'b0);
  check_figure("latency_credit_in_to_credit_out_cycles", credit_worst, 4, 1'b0);
  finish_traffic(quiet_link(), "latency");
endtask

// delivered flits per cycle in each direction over a window
task automatic measure_rates(int window, output real rate[SIDES]);  /*verilator no_inline_task*/
  longint start[SIDES];
  for (int s = 0; s < SIDES; s++) start[s] = streams[s].delivered;
  wait_cycles(window);
  for (int s = 0; s < SIDES; s++) rate[s] = real'(streams[s].delivered - start[s]) / real'(window);
endtask

// single flits spread over the VCs, both directions, receivers returning credits at once
task automatic full_load();  /*verilator no_inline_task*/
  credit_mode(SIDE_A, CREDIT_AT_ONCE);
  credit_mode(SIDE_B, CREDIT_AT_ONCE);
  stream_line_percent[SIDE_A] = 0;
  stream_line_percent[SIDE_B] = 0;
  start_traffic(SIDE_A);
  start_traffic(SIDE_B);
  wait_cycles(500);
endtask

task automatic test_throughput();  /*verilator no_inline_task*/
  real rate[SIDES];
  start_link("throughput: bring-up");
  full_load();
  measure_rates(4000, rate);
  check_figure("throughput_a_to_b_flits_per_cycle", rate[SIDE_A], 1.0, 1'b1);
  check_figure("throughput_b_to_a_flits_per_cycle", rate[SIDE_B], 1.0, 1'b1);
  finish_traffic(quiet_link(), "throughput");
endtask

task automatic test_throughput_err();  /*verilator no_inline_task*/
  real rate[SIDES];
  int window = 20000;
  void'($value$plusargs("LENGTH=%d", window));
  start_link("throughput_err: bring-up");
  full_load();
  bond.set_errors(0, 1000);
  bond.set_errors(1, 1000);
  measure_rates(window, rate);
  bond.set_errors(0, 0);
  bond.set_errors(1, 0);
  $display("throughput_err: %0d and %0d frames corrupted in %0d cycles", bond.corrupted[0],
           bond.corrupted[1], window);
  check_figure("throughput_errors_1_in_1000_a_to_b_flits_per_cycle", rate[SIDE_A], 0.95, 1'b1);
  check_figure("throughput_errors_1_in_1000_b_to_a_flits_per_cycle", rate[SIDE_B], 0.95, 1'b1);
  finish_traffic(quiet_link(), "throughput_err");
endtask

// one corrupted data frame at a time: edges from its arrival to the delivery of its flit
task automatic test_recovery();  /*verilator no_inline_task*/
  longint worst = 0;
  start_link("recovery: bring-up");
  full_load();
  for (int i = 0; i < 20; i++) begin
    int d = i % 2;
    killed_t k;
    bond.kill(d, KILL_NEW_FLIT, 1);
    wait_kills(d, KILL_NEW_FLIT, 200, "recovery");
    k = bond.killed[d][$];
    streams[d].watch(k.frame.flit.data[63:32]);
    while (streams[d].watch_cycle < 0 && cycle - k.stamp < 500) @(posedge clk);
    check(streams[d].watch_cycle >= 0, $sformatf(
          "recovery: flit %0d of the corrupted frame arrived", i));
    if (streams[d].watch_cycle - k.stamp > worst) worst = streams[d].watch_cycle - k.stamp;
    wait_cycles(100);
  end
  check_figure("recovery_cycles_from_corrupted_frame_to_its_flit", worst, 16, 1'b0);
  finish_traffic(quiet_link(), "recovery");
endtask

// traffic resumes within 1,000 cycles of a RETRAIN write at either end
task automatic test_retrain_time();  /*verilator no_inline_task*/
  expect_t e = quiet_link();
  longint  resume_cycles;
  longint  worst = 0;
  start_link("retrain_time: bring-up");
  full_load();
  for (int i = 0; i < 4; i++) begin
    retrain_by_write(i % 2, resume_cycles, "retrain_time");
    if (resume_cycles > worst) worst = resume_cycles;
    wait_cycles(300);
  end
  check_figure("retrain_cycles_from_trigger_to_traffic", worst, 1000, 1'b0);
  e.crc_exact = 1'b0;
  e.retrains[SIDE_A] = 4;
  e.retrains[SIDE_B] = 4;
  finish_traffic(e, "retrain_time");
endtask
