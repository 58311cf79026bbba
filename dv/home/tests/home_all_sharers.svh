// every cache but one shares the line, so one snoop must reach 62 caches
task automatic share_everywhere(bit [39:0] addr, int except,
                                string what);  /*verilator no_inline_task*/
  int first = -1;
  for (int n = 0; n < 64; n++) begin
    if (caches[n] == null || n == except) continue;
    if (first < 0) begin
      first = n;
      serve(n, RD_SHARED, addr, what);
      wait_quiet(2000, what);
    end else begin
      check(caches[n].request(RD_SHARED, addr), $sformatf("%s: RD_SHARED from cache %0d", what, n));
    end
  end
  wait_quiet(20000, what);
  for (int n = 0; n < 64; n++) begin
    if (caches[n] == null || n == except) continue;
    if (caches[n].state_of(addr) != ST_S) begin
      fail($sformatf("%s: cache %0d holds the line in state %0d", what, n, caches[n].state_of(addr)
           ));
    end
  end
endtask

task automatic check_one_snoop(int requester, bit [39:0] addr, int snoops_before, int targets,
                               string what);  /*verilator no_inline_task*/
  bit [31:0] value;
  int index = -1;
  int copies = 0;
  wait_cycles(LOG_DELAY + 4);
  reg_read(REG_CNT + 4 * CNT_SNOOPS, value);
  check_value({what, ": SNOOPS"}, value, snoops_before + 1);
  reg_read(REG_CNT + 4 * CNT_TARGETS, value);
  check_value({what, ": SNOOP_TARGETS"}, value, targets);
  for (int n = 0; n < 64; n++) begin
    if (caches[n] == null || n == requester) continue;
    foreach (caches[n].snp_log[i]) begin
      if (caches[n].snp_log[i].addr != addr) continue;
      copies++;
      if (index < 0) index = caches[n].snp_log[i].tag[4:0];
      if (caches[n].snp_log[i].tag != make_tag(SNP_INV, index)) begin
        fail($sformatf(
             "%s: cache %0d got snoop tag %02h, others %02h",
             what,
             n,
             caches[n].snp_log[i].tag,
             make_tag(
                 SNP_INV, index
             )
             ));
      end
    end
  end
  check_value({what, ": snoop copies received"}, copies, targets);
  copies = 0;
  foreach (caches[requester].snp_log[i]) if (caches[requester].snp_log[i].addr == addr) copies++;
  check_value({what, ": snoops at the requester"}, copies, 0);
endtask

task automatic test_all_sharers();  /*verilator no_inline_task*/
  bit [39:0] line_a = system.line_addr(40'h5a5 << 3, 77);
  bit [39:0] line_b = system.line_addr(40'h3c3 << 3, 78);
  int writer = 20;
  bit [31:0] value;

  // every cache shares line a, then one of them upgrades
  share_everywhere(line_a, -1, "line held by all 63 caches");
  foreach (caches[n]) if (caches[n] != null) caches[n].snp_log.delete();
  reg_write(REG_CNT_CTRL, 1);
  serve(writer, CLEAN_UNIQUE, line_a, "CLEAN_UNIQUE against 62 sharers");
  wait_quiet(4000, "CLEAN_UNIQUE against 62 sharers");
  expect_response(writer, GRANT_E, "CLEAN_UNIQUE against 62 sharers");
  check_one_snoop(writer, line_a, 0, 62, "CLEAN_UNIQUE against 62 sharers");
  reg_read(REG_CNT + 4 * CNT_MEM_READS, value);
  check_value("CLEAN_UNIQUE reads no memory", value, 0);
  check(caches[writer].store(line_a), "store after the upgrade");

  // 62 caches share line b, the 63rd asks to own it
  share_everywhere(line_b, writer, "line held by 62 caches");
  foreach (caches[n]) if (caches[n] != null) caches[n].snp_log.delete();
  reg_write(REG_CNT_CTRL, 1);
  serve(writer, RD_UNIQUE, line_b, "RD_UNIQUE against 62 sharers");
  wait_quiet(4000, "RD_UNIQUE against 62 sharers");
  expect_response(writer, DATA_E, "RD_UNIQUE against 62 sharers");
  check_one_snoop(writer, line_b, 0, 62, "RD_UNIQUE against 62 sharers");

  flush_caches(20000, "all_sharers flush");
  check_memory("all_sharers");
  probe_directory("all_sharers probe");
  check_memory("all_sharers after the probe");
  model.check_idle("all_sharers");
  model.check_empty("all_sharers");
  check_registers_idle();
  expect_no_errors("all_sharers");
endtask
