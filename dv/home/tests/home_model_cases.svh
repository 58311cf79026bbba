// the counterexamples of the protocol models, as directed tests

// A grant in flight must keep its line from being back-invalidated until the COMP_ACK is in.
// First the line is the way at the victim pointer while its DATA_E is held in the network, so
// the miss must take the next way. Then every way's grant is held, and the miss waits and only
// takes the line once its COMP_ACK is in.
task automatic test_cex_comp_ack();  /*verilator no_inline_task*/
  bit [39:0] lines[$];
  bit [39:0] busy[$];
  bit [39:0] victim;
  bit [39:0] miss;
  int pool[$];
  int holders[$];
  int set = 44;
  int owner = 2;
  int grantee = 3;
  int missing = 4;
  longint since;
  longint comp_edge;
  longint snoop_edge;
  bit line;

  start_directed(40000);
  fill_set_in_order(lines, set, '{owner}, 1'b0, "cex_comp_ack");

  // line 0 is granted to another cache, its DATA_E held in the network
  since = port_edge;
  net_ctl.hold(CLS_RSP, HOME, grantee);
  check(caches[grantee].request(RD_UNIQUE, lines[0]), "cex_comp_ack: RD_UNIQUE of way 0");
  wait_port(PORT_RSP, lines[0], since, 1, 2000);
  busy.push_back(lines[0]);
  miss   = fresh_line(set);
  victim = shadow_allocate(miss, busy);
  check_value("cex_comp_ack: the shadow passes the granted line by", victim, lines[1]);
  serve(missing, RD_SHARED, miss, "cex_comp_ack: miss while the grant is in flight");
  wait_model_free(victim, 2000, "cex_comp_ack: back-invalidation");
  expect_snoop(victim, SNP_INV, node_bit(owner), since, "cex_comp_ack: victim");
  expect_count("cex_comp_ack: snoops of the granted line", PORT_SNP_OFFER, lines[0], since, 1);
  net_ctl.release_pair(CLS_RSP, HOME, grantee);
  wait_quiet(4000, "cex_comp_ack: grant released");
  expect_response(grantee, DATA_E, "cex_comp_ack: grant");
  check(caches[grantee].state_of(lines[0]) == ST_E, "cex_comp_ack: the grantee keeps its line");

  // every way's grant in flight: the miss waits, then back-invalidates a line after its COMP_ACK
  pick_nodes(60, pool);
  void'(pool.pop_front());
  void'(pool.pop_front());
  void'(pool.pop_front());
  take_from(pool, WAYS, holders);
  lines.delete();
  since = port_edge;
  foreach (holders[i]) begin
    lines.push_back(fresh_line(set + 1));
    net_ctl.hold(CLS_RSP, HOME, holders[i]);
    check(caches[holders[i]].request(RD_UNIQUE, lines[i]), "cex_comp_ack: holder");
  end
  wait_port(PORT_RSP, ANY_LINE, since, WAYS, 2000);
  miss = fresh_line(set + 1);
  check(caches[missing].request(RD_SHARED, miss), "cex_comp_ack: miss with every grant in flight");
  wait_cycles(300);
  expect_count("cex_comp_ack: snoops, every grant in flight", PORT_SNP_OFFER, ANY_LINE, since, 0);
  foreach (holders[i]) net_ctl.release_pair(CLS_RSP, HOME, holders[i]);
  wait_quiet(4000, "cex_comp_ack: grants released");
  expect_response(missing, DATA_E, "cex_comp_ack: miss");
  foreach (holders[i]) begin
    snoop_edge = first_port(PORT_SNP_OFFER, lines[i], since);
    if (snoop_edge < 0) continue;
    comp_edge = rsp_in_edge(holders[i], COMP_ACK, lines[i], since, line);
    check(comp_edge > 0 && snoop_edge > comp_edge, $sformatf(
          "cex_comp_ack: back-invalidation offered at %0d, COMP_ACK accepted at %0d",
          snoop_edge,
          comp_edge
          ));
  end
  expect_count("cex_comp_ack: back-invalidations", PORT_SNP, ANY_LINE, since, 1);
  finish_directed("cex_comp_ack");
endtask

// The owner's WB_DATA must reach memory before a later read of the line is served.
task automatic test_cex_wb_data();  /*verilator no_inline_task*/
  bit [39:0] addr;
  bit [511:0] stored;
  int owner = 5;
  int reader = 6;
  longint since;
  longint write_done;
  longint read_edge;

  start_directed(40000);

  // in sequence
  addr = fresh_line(12);
  make_owner(owner, addr, 1, "cex_wb_data");
  stored = truth.last_value(addr);
  since  = port_edge;
  complete_request(owner, WRITE_BACK, addr, "cex_wb_data: WRITE_BACK");
  complete_request(reader, RD_SHARED, addr, "cex_wb_data: read after the WRITE_BACK");
  expect_response(reader, DATA_E, "cex_wb_data: read after the WRITE_BACK");
  check(caches[reader].data[addr] == stored, "cex_wb_data: the read returns the written-back data");
  expect_memory(addr, since, 1, 1, "cex_wb_data");

  // the read arrives while the WB_DATA is held and memory writes are slow
  addr = fresh_line(13);
  make_owner(owner, addr, 1, "cex_wb_data, held");
  stored = truth.last_value(addr);
  memories[HOME].latency_min = 80;
  memories[HOME].latency_max = 80;
  since = port_edge;
  net_ctl.hold(CLS_RSP, owner, HOME);
  check(caches[owner].request(WRITE_BACK, addr), "cex_wb_data: held WRITE_BACK");
  wait_until_idle(owner, addr, 2000, "cex_wb_data: WB_GO");
  check(caches[reader].request(RD_SHARED, addr), "cex_wb_data: read while the WB_DATA is held");
  wait_cycles(200);
  check_value("cex_wb_data: outputs for the line besides WB_GO", count_outputs(addr, since), 1);
  net_ctl.release_pair(CLS_RSP, owner, HOME);
  wait_quiet(4000, "cex_wb_data: held WRITE_BACK");
  expect_response(reader, DATA_E, "cex_wb_data: read after the held WRITE_BACK");
  check(caches[reader].data[addr] == stored, "cex_wb_data: the read returns the held data");
  write_done = first_port(PORT_WRITE_DONE, addr, since);
  read_edge  = first_port(PORT_READ_OFFER, addr, since);
  check(write_done > 0 && read_edge > write_done, $sformatf(
        "cex_wb_data: read offered at %0d, write answered at %0d", read_edge, write_done));
  quiet_environment();
  finish_directed("cex_wb_data");
endtask
