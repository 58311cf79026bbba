// each request type on idle lines, one transaction at a time
task automatic smoke_step(int node, int op, bit [39:0] addr, int response,
                          string what);  /*verilator no_inline_task*/
  serve(node, op, addr, what);
  expect_response(node, response, what);
  wait_quiet(2000, what);
endtask

// waits until the cache has its answer and the home has completed the transaction
task automatic wait_line_free(int node, bit [39:0] addr, int budget,
                              string what);  /*verilator no_inline_task*/
  int waited = 0;
  bn_home_line line = model.line_of(addr);
  while ((!caches[node].idle() || line.cur >= 0 || line.pending.size() != 0) && waited < budget) begin
    @(posedge clk);
    waited++;
  end
  wait_cycles(4);
  check(caches[node].idle() && line.cur < 0, $sformatf(
        "%s: not complete after %0d cycles", what, budget));
endtask

task automatic test_smoke();  /*verilator no_inline_task*/
  bit [39:0] lines [$];
  bit [31:0] value;
  bit [31:0] retries;

  for (int i = 0; i < 6; i++)
    lines.push_back(system.line_addr(40'(1000 + 17 * i) << 3, 3 + 40 * i));

  // line 0: read in E, store, write back
  smoke_step(1, RD_SHARED, lines[0], DATA_E, "RD_SHARED of a line in I");
  check(caches[1].store(lines[0]), "store into a line held in E");
  smoke_step(1, WRITE_BACK, lines[0], WB_GO, "WRITE_BACK of a line in M");
  check(caches[1].rsp_log.size() == 2 && memories[HOME].read(lines[0]) == truth.last_value(lines[0]
        ), "WRITE_BACK data reaches memory");

  // line 1: unique read, then EVICT from E
  smoke_step(2, RD_UNIQUE, lines[1], DATA_E, "RD_UNIQUE of a line in I");
  smoke_step(2, EVICT, lines[1], EVICT_ACK, "EVICT of a line in E");

  // line 2: share from a clean owner, upgrade, share from a dirty owner, unique over sharers
  smoke_step(3, RD_SHARED, lines[2], DATA_E, "first RD_SHARED");
  smoke_step(4, RD_SHARED, lines[2], DATA_S, "RD_SHARED of a line in E elsewhere");
  check(caches[3].state_of(lines[2]) == ST_S, "clean owner downgraded to S");
  smoke_step(4, CLEAN_UNIQUE, lines[2], GRANT_E, "CLEAN_UNIQUE with one other sharer");
  check(caches[3].state_of(lines[2]) == ST_I, "other sharer invalidated");
  check(caches[4].store(lines[2]), "store after GRANT_E");
  smoke_step(5, RD_SHARED, lines[2], DATA_S, "RD_SHARED of a line in M elsewhere");
  check(memories[HOME].read(lines[2]) == truth.last_value(lines[2]),
        "dirty data written to memory on SNP_SHARE");
  smoke_step(6, RD_UNIQUE, lines[2], DATA_E, "RD_UNIQUE of a line in S at two caches");
  check(caches[4].state_of(lines[2]) == ST_I && caches[5].state_of(lines[2]) == ST_I,
        "sharers invalidated by RD_UNIQUE");

  // line 3: RD_UNIQUE over a dirty owner, then CLEAN_UNIQUE that lost its copy is served as RD_UNIQUE
  smoke_step(7, RD_UNIQUE, lines[3], DATA_E, "RD_UNIQUE of a line in I");
  check(caches[7].store(lines[3]), "store before a RD_UNIQUE elsewhere");
  smoke_step(8, RD_UNIQUE, lines[3], DATA_E, "RD_UNIQUE of a line in M elsewhere");
  check(caches[8].store(lines[3]), "store after the ownership moved");
  smoke_step(9, RD_SHARED, lines[3], DATA_S, "RD_SHARED of a line in M elsewhere");

  // both sharers upgrade; the second request is held in the network until the first completes
  net_ctl.hold(CLS_REQ, 9, HOME);
  check(caches[8].request(CLEAN_UNIQUE, lines[3]), "CLEAN_UNIQUE from S");
  check(caches[9].request(CLEAN_UNIQUE, lines[3]), "second CLEAN_UNIQUE from S");
  wait_line_free(8, lines[3], 3000, "first CLEAN_UNIQUE");
  expect_response(8, GRANT_E, "CLEAN_UNIQUE of a line in S at two caches");
  check(caches[9].outstanding.exists(lines[3]) && caches[9].outstanding[lines[3]].invalidated,
        "second CLEAN_UNIQUE lost its copy");
  net_ctl.release_pair(CLS_REQ, 9, HOME);
  wait_quiet(3000, "CLEAN_UNIQUE that lost its copy");
  expect_response(9, DATA_E, "CLEAN_UNIQUE that lost its copy");
  check(caches[8].state_of(lines[3]) == ST_I && caches[9].state_of(lines[3]) == ST_E,
        "ownership after the second CLEAN_UNIQUE");

  // line 4: shared by three, RD_SHARED without a snoop, EVICT from S
  smoke_step(11, RD_SHARED, lines[4], DATA_E, "RD_SHARED of a line in I");
  smoke_step(12, RD_SHARED, lines[4], DATA_S, "RD_SHARED of a line in E elsewhere");
  smoke_step(13, RD_SHARED, lines[4], DATA_S, "RD_SHARED of a line in S");
  check(caches[11].snp_log.size() == 1 && caches[12].snp_log.size() == 0,
        "RD_SHARED of a shared line snoops nobody");
  smoke_step(11, EVICT, lines[4], EVICT_ACK, "EVICT of a line in S");

  // line 5: WRITE_BACK of a clean line
  smoke_step(14, RD_UNIQUE, lines[5], DATA_E, "RD_UNIQUE of a line in I");
  smoke_step(14, WRITE_BACK, lines[5], WB_GO, "WRITE_BACK of a line in E");

  // the flush below sends the sharers' EVICTs of one line together, so they may wait on each other
  wait_cycles(LOG_DELAY + 4);
  reg_read(REG_CNT + 4 * CNT_RETRIES, value);
  check_value("RETRIES with requests one at a time", value, 0);
  flush_caches(8000, "smoke flush");
  check_memory("smoke");
  model.check_idle("smoke");
  model.check_empty("smoke");
  check_registers_idle();
  reg_read(REG_CNT + 4 * CNT_BACK_INVALS, value);
  check_value("BACK_INVALS with free ways", value, 0);
  reg_read(REG_CNT + 4 * CNT_RETRIES, retries);

  // a request that meets its line busy waits once
  caches[15].hold_comp = 1'b1;
  check(caches[15].request(RD_UNIQUE, lines[0]), "RD_UNIQUE with its COMP_ACK held");
  wait_cycles(200);
  check(caches[16].request(RD_SHARED, lines[0]), "RD_SHARED of the busy line");
  wait_cycles(200);
  check(caches[16].outstanding.exists(lines[0]), "RD_SHARED waits for the busy line");
  caches[15].hold_comp = 1'b0;
  caches[15].release_comp();
  wait_quiet(3000, "request behind a busy line");
  expect_response(16, DATA_S, "RD_SHARED behind a RD_UNIQUE");
  wait_cycles(LOG_DELAY + 4);
  reg_read(REG_CNT + 4 * CNT_RETRIES, value);
  check_value("RETRIES after one wait for a busy line", value, retries + 1);

  flush_caches(8000, "smoke second flush");
  check_memory("smoke end");
  probe_directory("smoke probe");
  check_memory("smoke after the probe");
  model.check_idle("smoke end");
  check_registers_idle();
  expect_no_errors("smoke");
endtask
