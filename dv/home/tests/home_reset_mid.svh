// reset under traffic, a request offered in the first cycle after the release, then traffic again
task automatic test_reset_mid();  /*verilator no_inline_task*/
  bit [39:0] pool[$];
  bit [39:0] first_line;
  hmsg_t first;
  bit [31:0] value;
  longint accepted_edge;
  bn_home_line line;

  random_environment();
  make_pool(20, 3, pool);
  start_traffic(pool, 63, 1'b0);
  wait_cycles(1500 + $urandom_range(300));

  // reset everything that talks to the home, between clock edges
  fork
    reset_all(8);
    begin
      wait (!rst_n);
      #(1ns);
      first_line = pool[0];
      check(caches[30].request(RD_SHARED, first_line), "request prepared during reset");
      first = caches[30].req_queue.pop_back();
      net_ctl.preload.push_back(first);
    end
  join
  check_value("requests accepted before the release", model.line_of(first_line).pending.size(), 0);

  wait_start();
  fork
    reg_read(REG_STATUS, value);
    begin
      accepted_edge = -1;
      repeat (3) begin
        @(posedge clk);
        #(0.1ns);
        line = model.line_of(first_line);
        if (accepted_edge < 0 && line.pending.size() != 0) accepted_edge = line.pending[0].stamp;
      end
    end
  join
  check_value("REQ offered in the first cycle is accepted at the stamp after E2", accepted_edge,
              release_edge + 1);
  check_value("STATUS in the first cycle: INIT_DONE", value[0], 0);

  // the request waits in the intake queue during the walk
  wait_cycles(20);
  reg_read(REG_STATUS, value);
  check_value("STATUS during the walk: intake occupancy", value[31:24], 1);
  check_value("STATUS during the walk: INIT_DONE", value[0], 0);

  wait_quiet(4000, "first request after reset");
  expect_response(30, DATA_E, "first request after reset");
  reg_read(REG_STATUS, value);
  check_value("STATUS after the walk: INIT_DONE", value[0], 1);

  // traffic again
  start_traffic(pool, 63, 1'b0);
  wait_cycles(3000);
  stop_traffic();
  wait_quiet(30000, "traffic after reset");
  flush_caches(30000, "reset_mid flush");
  check_memory("reset_mid");
  probe_directory("reset_mid probe");
  check_memory("reset_mid after the probe");
  model.check_idle("reset_mid");
  model.check_empty("reset_mid");
  check_registers_idle();
  expect_no_errors("reset_mid");
endtask
