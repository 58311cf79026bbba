// random requests from many caches over a small pool of lines
task automatic start_traffic(ref bit [39:0] pool[$], input int caches_used,
                             input bit loaded);  /*verilator no_inline_task*/
  int think_max = 12;
  int used = 0;
  void'($value$plusargs("THINK_MAX=%d", think_max));
  foreach (caches[n]) begin
    if (caches[n] == null) continue;
    used++;
    if (used > caches_used) break;
    caches[n].pool = pool;
    caches[n].keep_loaded = loaded;
    caches[n].think_min = 0;
    caches[n].think_max = loaded ? 0 : $urandom_range(think_max, 1);
    caches[n].snp_ready_percent = $urandom_range(100, 40);
    caches[n].rsp_ready_percent = $urandom_range(100, 40);
    caches[n].random_on = 1'b1;
  end
endtask

task automatic stop_traffic();  /*verilator no_inline_task*/
  foreach (caches[n]) if (caches[n] != null) caches[n].random_on = 1'b0;
endtask

function automatic void random_environment();
  int percent = 70;
  void'($value$plusargs("READY=%d", percent));
  net_ctl.send_ready_percent = percent;
  net_ctl.home_send_ready_percent = percent;
  memories[HOME].ready_percent = percent;
  memories[HOME].latency_min = 1;
  memories[HOME].latency_max = 40;
  if ($test$plusargs("ZERO_DELAY")) net_ctl.quiet();
  net_ctl.streaming = $test$plusargs("STREAM");
endfunction

// status and counters read under traffic; the model checks what is settled
task automatic poll_registers(int cycles);  /*verilator no_inline_task*/
  bit [31:0] value;
  int waited = 0;
  while (waited < cycles) begin
    wait_cycles(200);
    waited += 200;
    reg_read(REG_STATUS, value);
    reg_read(REG_CNT + 4 * $urandom_range(NUM_COUNTERS - 1), value);
  end
endtask

task automatic test_random();  /*verilator no_inline_task*/
  bit [39:0] pool[$];
  int lines = 16;
  int sets_used = 4;
  int caches_used = 63;
  int traffic = 6000;
  int loaded = 0;
  int peak = 0;

  void'($value$plusargs("LINES=%d", lines));
  void'($value$plusargs("SETS_USED=%d", sets_used));
  void'($value$plusargs("CACHES=%d", caches_used));
  void'($value$plusargs("TRAFFIC=%d", traffic));
  void'($value$plusargs("LOADED=%d", loaded));
  $display("random: %0d lines in %0d sets, %0d caches, %0d cycles%s", lines, sets_used,
           caches_used, traffic, loaded ? ", MAX_OUT outstanding" : "");

  random_environment();
  make_pool(lines, sets_used, pool);
  start_traffic(pool, caches_used, loaded != 0);
  fork
    poll_registers(traffic);
    begin
      for (int c = 0; c < traffic; c++) begin
        int out = 0;
        @(posedge clk);
        foreach (caches[n]) if (caches[n] != null) out += caches[n].outstanding.size();
        if (out > peak) peak = out;
      end
    end
  join
  stop_traffic();
  $display("random: at most %0d requests outstanding", peak);
  if (loaded != 0) check(peak > caches_used, "caches kept more than one request outstanding");

  wait_quiet(30000, "random traffic drain");
  flush_caches(30000, "random flush");
  check_memory("random");
  probe_directory("random probe");
  check_memory("random after the probe");
  model.check_idle("random");
  model.check_empty("random");
  check_registers_idle();
  expect_no_errors("random");
  $display("random: %0d lookups, %0d back-invalidations, %0d grants", model.lookups,
           model.counts[CNT_BACK_INVALS], total_grants());
endtask

function automatic longint total_grants();
  longint total = 0;
  foreach (caches[n]) if (caches[n] != null) total += caches[n].grants;
  return total;
endfunction
