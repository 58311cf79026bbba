// design-review cases: the victim's line met in the pipeline, completions in the decision
// cycle of a wait, and a stale RSP after reset

// Releases two held network pairs so that the second reaches the home offset cycles after
// the first (before it when offset is negative).
task automatic release_apart(int first_class, int first_node, int second_class, int second_node,
                             int offset);  /*verilator no_inline_task*/
  between_edges();
  if (offset < 0) net_ctl.release_pair(second_class, second_node, HOME);
  else net_ctl.release_pair(first_class, first_node, HOME);
  repeat (offset < 0 ? -offset : offset) @(posedge clk);
  #(0.2ns);
  if (offset < 0) net_ctl.release_pair(first_class, first_node, HOME);
  else net_ctl.release_pair(second_class, second_node, HOME);
endtask

function automatic void offset_window(output int low, output int high, input int default_low,
                                      input int default_high);
  low  = default_low;
  high = default_high;
  void'($value$plusargs("OFFSET_MIN=%d", low));
  void'($value$plusargs("OFFSET_MAX=%d", high));
  if ($value$plusargs("OFFSET=%d", low)) high = low;
endfunction

function automatic bit run_case(string name);
  string chosen;
  if (!$value$plusargs("CASE=%s", chosen)) return 1'b1;
  return chosen == name;
endfunction

// A miss of a full set whose victim is line 0 (dirty, way 0), and a request for line 0 or its
// owner's WRITE_BACK arriving around the miss. Either order is legal; the data must survive.
task automatic victim_line_case(bit write_back, int offset);  /*verilator no_inline_task*/
  bit [39:0] lines[$];
  bit [39:0] miss;
  bit [511:0] stored;
  int set = 99;
  int owner = 2;
  int others = 3;
  int missing = 4;
  int reader = 5;
  int second = write_back ? owner : reader;
  string what = $sformatf(
      "victim_line %s, offset %0d", write_back ? "WRITE_BACK" : "request", offset
  );
  longint since;
  longint gap;
  int got;
  bit line;
  bit [31:0] binvs;
  bit [31:0] retries;

  fresh_start(what);
  fill_set_in_order(lines, set, '{owner, others}, 1'b1, what);
  stored = truth.last_value(lines[0]);

  since  = port_edge;
  miss   = fresh_line(set);
  hold_requests(missing);
  hold_requests(second);
  check(caches[missing].request(RD_SHARED, miss), {what, ": miss"});
  if (write_back) check(caches[owner].request(WRITE_BACK, lines[0]), {what, ": WRITE_BACK"});
  else check(caches[reader].request(RD_SHARED, lines[0]), {what, ": read of line 0"});
  wait_cycles(10);
  release_apart(CLS_REQ, missing, CLS_REQ, second, offset);
  wait_quiet(6000, what);
  gap = first_port(PORT_REQ, lines[0], since) - first_port(PORT_REQ, miss, since);
  read_counter(CNT_BACK_INVALS, binvs);
  read_counter(CNT_RETRIES, retries);
  expect_response(missing, DATA_E, {what, ": miss"});

  if (write_back) begin
    check(rsp_in_edge(owner, WB_DATA, lines[0], since, line) > 0, {what, ": WB_DATA"});
    expect_response(owner, WB_GO, what);
    if (line) begin
      check_value({what, ": BACK_INVALS when the WRITE_BACK went first"}, binvs, 0);
      expect_count({what, ": snoops, WRITE_BACK first"}, PORT_SNP_OFFER, ANY_LINE, since, 0);
    end else begin
      check_value({what, ": BACK_INVALS when the miss went first"}, binvs, 1);
      expect_snoop(lines[0], SNP_INV, node_bit(owner), since, what);
      check(rsp_in_edge(owner, SNP_ACK, lines[0], since, line) > 0 && line, {
            what, ": the write-back buffer answers the back-invalidation with the data"});
    end
    expect_memory(lines[0], since, 0, 1, what);
    $display("victim_line: WRITE_BACK offset %0d, accepted %0d cycles after the miss, %s", offset,
             gap, binvs == 0 ? "looked up first" : "back-invalidated first");
  end else begin
    got = last_response(reader);
    check(got == DATA_S || got == DATA_E, $sformatf(
          "%s: read of line 0 answered %s", what, got < 0 ? "nothing" : rsp_name(got)));
    check(caches[reader].data[lines[0]] == stored, {what, ": read of line 0 returns its data"});
    check_value({what, ": BACK_INVALS"}, binvs, got == DATA_S ? 1 : 2);
    check(retries <= 1, $sformatf("%s: RETRIES %0d", what, retries));
    $display("victim_line: request offset %0d, accepted %0d cycles after the miss, %s", offset, gap,
             got == DATA_S ? "hit before the victim choice" : "waited for the back-invalidation");
  end
  check(memories[HOME].read(lines[0]) == stored, {what, ": memory holds line 0"});
  model.check_idle(what);
endtask

// The same miss, with line 0 shared and a CLEAN_UNIQUE of one sharer arriving around it. Looked
// up first it gets GRANT_E, looked up after the victim choice it has lost its copy and gets DATA_E.
task automatic victim_clean_unique_case(int offset);  /*verilator no_inline_task*/
  bit [39:0] lines[$];
  bit [39:0] miss;
  bit [511:0] stored;
  int set = 99;
  int owner = 2;
  int others = 3;
  int missing = 4;
  int sharer = 5;
  string what = $sformatf("victim_line CLEAN_UNIQUE, offset %0d", offset);
  string outcome;
  longint since;
  int got;

  fresh_start(what);
  fill_set_in_order(lines, set, '{owner, others}, 1'b0, what);
  complete_request(sharer, RD_SHARED, lines[0], what);
  stored = truth.last_value(lines[0]);

  since  = port_edge;
  miss   = fresh_line(set);
  hold_requests(missing);
  hold_requests(sharer);
  check(caches[missing].request(RD_SHARED, miss), {what, ": miss"});
  check(caches[sharer].request(CLEAN_UNIQUE, lines[0]), {what, ": CLEAN_UNIQUE of line 0"});
  wait_cycles(10);
  release_apart(CLS_REQ, missing, CLS_REQ, sharer, offset);
  wait_quiet(6000, what);
  expect_response(missing, DATA_E, {what, ": miss"});

  got = last_response(sharer);
  check(got == GRANT_E || got == DATA_E, $sformatf(
        "%s: CLEAN_UNIQUE answered %s", what, got < 0 ? "nothing" : rsp_name(got)));
  check(caches[sharer].data[lines[0]] == stored, {what, ": the sharer holds the data of line 0"});
  check(memories[HOME].read(lines[0]) == stored, {what, ": memory holds line 0"});
  outcome = got == GRANT_E ? "looked up first" : "lost its copy to the back-invalidation";
  $display("victim_line: CLEAN_UNIQUE offset %0d, %s", offset, outcome);
  model.check_idle(what);
endtask

task automatic test_victim_line();  /*verilator no_inline_task*/
  int low;
  int high;
  offset_window(low, high, -3, 12);
  cycle_budget = 2000 * (high - low + 1) * 3 + 40000;
  quiet_environment();
  for (int offset = low; offset <= high; offset++) begin
    if (run_case("request")) victim_line_case(1'b0, offset);
    if (run_case("write_back")) victim_line_case(1'b1, offset);
    if (run_case("clean_unique")) victim_clean_unique_case(offset);
  end
  finish_directed("victim_line");
endtask

// a transaction completes around the decision of a request that waits on its line
task automatic wake_line_case(int offset);  /*verilator no_inline_task*/
  bit [39:0] addr;
  int first = 2;
  int second = 3;
  string what = $sformatf("wake on a line, offset %0d", offset);
  longint since;

  fresh_start(what);
  addr = fresh_line(60);
  net_ctl.hold(CLS_RSP, first, HOME);
  check(caches[first].request(RD_UNIQUE, addr), {what, ": first request"});
  wait_until_idle(first, addr, 2000, what);
  wait_cycles(10);
  since = port_edge;
  hold_requests(second);
  check(caches[second].request(RD_SHARED, addr), {what, ": second request"});
  wait_cycles(10);
  release_apart(CLS_REQ, second, CLS_RSP, first, offset);
  wait_granted('{second}, 1000, what);
  wait_quiet(4000, what);
  expect_response(second, DATA_S, what);
  expect_snoop(addr, SNP_SHARE, node_bit(first), since, what);
  report_wake_gap(what, since, addr, first, addr);
  model.check_idle(what);
endtask

// every way held, the way at the victim pointer completes around the decision of a miss
task automatic wake_way_case(int offset);  /*verilator no_inline_task*/
  int pool[$];
  int holders[$];
  bit [39:0] lines[$];
  bit [39:0] miss;
  int missing;
  int lowest;
  int set = 61;
  string what = $sformatf("wake on a way, offset %0d", offset);
  longint since;

  fresh_start(what);
  pick_nodes(60, pool);
  take_from(pool, WAYS, holders);
  missing = pool[0];
  foreach (holders[i]) net_ctl.hold(CLS_RSP, holders[i], HOME);
  foreach (holders[i]) begin
    lines.push_back(fresh_line(set));
    check(caches[holders[i]].request(RD_UNIQUE, lines[i]), {what, ": holder"});
  end
  wait_granted(holders, 4000, what);
  wait_cycles(10);
  lowest = lowest_grant(holders, lines);

  since  = port_edge;
  miss   = fresh_line(set);
  hold_requests(missing);
  check(caches[missing].request(RD_SHARED, miss), {what, ": miss"});
  wait_cycles(10);
  release_apart(CLS_REQ, missing, CLS_RSP, holders[lowest], offset);
  wait_granted('{missing}, 1000, what);
  foreach (holders[i]) net_ctl.release_pair(CLS_RSP, holders[i], HOME);
  wait_quiet(4000, what);
  expect_response(missing, DATA_E, what);
  expect_snoop(lines[lowest], SNP_INV, node_bit(holders[lowest]), since, what);
  report_wake_gap(what, since, miss, holders[lowest], lines[lowest]);
  model.check_idle(what);
endtask

// every entry in use, one held request completes around the decision of a miss
task automatic wake_entry_case(int offset);  /*verilator no_inline_task*/
  int owners[$];
  int holders[$];
  bit [39:0] held_lines[$];
  int last_set;
  bit [39:0] miss;
  int misser = PROBE_A;
  string what = $sformatf("wake on an entry, offset %0d", offset);
  longint since;

  fresh_start(what);
  fill_entries(BINV_ENTRIES, owners, holders, held_lines, last_set, 1'b1, what);
  since = port_edge;
  miss  = fresh_line(last_set);
  hold_requests(misser);
  check(caches[misser].request(RD_SHARED, miss), {what, ": miss"});
  wait_cycles(10);
  release_apart(CLS_REQ, misser, CLS_RSP, holders[0], offset);
  wait_granted('{misser}, 1000, what);
  foreach (holders[i]) net_ctl.release_pair(CLS_RSP, holders[i], HOME);
  foreach (owners[i]) begin
    caches[owners[i]].hold_acks = 1'b0;
    caches[owners[i]].release_acks();
  end
  wait_quiet(6000, what);
  expect_response(misser, DATA_E, what);
  report_wake_gap(what, since, miss, holders[0], held_lines[0]);
  model.check_idle(what);
endtask

function automatic void report_wake_gap(string what, longint since, bit [39:0] waiting_line,
                                        int completing, bit [39:0] completing_line);
  bit line;
  longint request_edge = first_port(PORT_REQ, waiting_line, since);
  longint complete_edge = rsp_in_edge(completing, COMP_ACK, completing_line, since, line);
  $display("%s: completing COMP_ACK accepted %0d cycles after the request", what,
           complete_edge - request_edge);
endfunction

task automatic test_wake();  /*verilator no_inline_task*/
  int low;
  int high;
  offset_window(low, high, -4, 16);
  cycle_budget = 4000 * (high - low + 1) * 3 + 40000;
  quiet_environment();
  for (int offset = low; offset <= high; offset++) begin
    if (run_case("line")) wake_line_case(offset);
    if (run_case("way")) wake_way_case(offset);
    if (run_case("entry")) wake_entry_case(offset);
  end
  finish_directed("wake");
endtask

// Stale RSPs after a reset: one offered in the first cycle after E2, one during the init walk and
// one after it. Each is logged as RSP_IDLE, the first one is recorded, and nothing else changes.
task automatic test_reset_stale();  /*verilator no_inline_task*/
  bit [39:0] lines[$];
  bit [31:0] value;
  hmsg_t first;
  longint since;

  start_directed(40000);
  for (int i = 0; i < 3; i++) lines.push_back(fresh_line(17 + 40 * i));
  complete_request(20, RD_UNIQUE, lines[0], "reset_stale: traffic before the reset");
  check(caches[20].store(lines[0]), "reset_stale: store before the reset");
  complete_request(21, RD_SHARED, lines[1], "reset_stale: traffic before the reset");
  complete_request(22, RD_SHARED, lines[1], "reset_stale: traffic before the reset");

  fork
    reset_all(8);
    begin
      wait (!rst_n);
      #(1ns);
      first = make_msg(CLS_RSP, 10, HOME, make_tag(SNP_ACK, 3), lines[0], 1'b1, initial_line(7));
      net_ctl.preload.push_back(first);
    end
  join
  wait_start();
  since = port_edge;
  wait_cycles(30);
  caches[11].raw_response(COMP_ACK, 9, lines[1], 1'b1, initial_line(8));
  wait_cycles(SETS + LOG_DELAY + 4);
  caches[12].raw_response(WB_DATA, 20, lines[2], 1'b1, initial_line(9));
  wait_cycles(60);

  check_value("reset_stale: outputs after the stale RSPs", count_outputs(ANY_LINE, since), 0);
  expect_count("reset_stale: stale RSPs accepted", PORT_RSP_IN, ANY_LINE, since, 3);
  reg_read(REG_ERR_STATUS, value);
  check_value("reset_stale: ERR_STATUS", value, 1 << E_RSP_IDLE);
  reg_read(REG_ERR_INFO, value);
  check_value("reset_stale: ERR_INFO records the first", value,
              E_RSP_IDLE | (10 << 8) | (SNP_ACK << 16));
  reg_read(REG_ERR_ADDR_LO, value);
  check_value("reset_stale: ERR_ADDR_LO", value, lines[0][31:0]);
  reg_read(REG_ERR_ADDR_HI, value);
  check_value("reset_stale: ERR_ADDR_HI", value, lines[0][39:32]);
  for (int k = 0; k < NUM_COUNTERS; k++) begin
    reg_read(REG_CNT + 12'(4 * k), value);
    check_value($sformatf("reset_stale: CNT[%0d]", k), value, 0);
  end
  reg_read(REG_STATUS, value);
  check_value("reset_stale: STATUS", value, 1);
  clear_errors();

  // the directory starts empty, so every line is read from memory without a snoop
  foreach (lines[i]) begin
    since = port_edge;
    complete_request(30 + i, RD_SHARED, lines[i], "reset_stale: read after the reset");
    expect_response(30 + i, DATA_E, "reset_stale: read after the reset");
    expect_no_snoop(lines[i], since, "reset_stale: read after the reset");
  end
  check(caches[30].data[lines[0]] == memories[HOME].read(lines[0]),
        "reset_stale: the stale SNP_ACK's data was not written");
  finish_directed("reset_stale");
endtask
