// the cases of the requests-that-meet table, each forced with holds in the network or the caches

// a snoop takes the data of a WRITE_BACK that waits for its lookup
task automatic race_write_back(bit share, string what);  /*verilator no_inline_task*/
  bit [39:0] addr = fresh_line(3 + 5 * row_count++);
  int owner = take_node();
  int reader = take_node();
  bit [511:0] stored;
  longint since;
  bit line;

  $display("race: %s", what);
  make_owner(owner, addr, 1, what);
  stored = truth.last_value(addr);
  hold_requests(owner);
  check(caches[owner].request(WRITE_BACK, addr), {what, ": WRITE_BACK"});
  wait_cycles(20);

  since = port_edge;
  check(caches[reader].request(share ? RD_SHARED : RD_UNIQUE, addr), {what, ": read"});
  wait_until_idle(reader, addr, 4000, what);
  expect_response(reader, share ? DATA_S : DATA_E, what);
  expect_snoop(addr, share ? SNP_SHARE : SNP_INV, node_bit(owner), since, what);
  check(rsp_in_edge(owner, SNP_ACK, addr, since, line) > 0 && line, {
        what, ": the write-back buffer answers with the data"});
  check(caches[reader].data[addr] == stored, {what, ": grant carries the written-back data"});
  wait_model_free(addr, 4000, what);
  expect_memory(addr, since, 0, 1, what);
  check(memories[HOME].read(addr) == stored, {what, ": memory holds the data"});

  since = port_edge;
  release_requests(owner);
  wait_quiet(4000, what);
  expect_response(owner, WB_GO, what);
  check(rsp_in_edge(owner, WB_DATA, addr, since, line) > 0 && !line, {
        what, ": the later WB_DATA carries no data"});
  expect_memory(addr, since, 0, 0, {what, ", after the WRITE_BACK"});
  if (share) probe_state(addr, DIR_S, node_bit(reader), what);
  else probe_state(addr, DIR_X, node_bit(reader), what);
endtask

// a snoop reaches a cache whose EVICT waits for its lookup
task automatic race_evict(int variant, string what);  /*verilator no_inline_task*/
  bit [39:0] addr = fresh_line(3 + 5 * row_count++);
  int holder = take_node();
  int other = take_node();
  int reader = take_node();
  bit unique_read = variant != 1;
  longint since;
  bit line;

  $display("race: %s", what);
  if (variant == 2) make_shared('{holder, other}, addr, what);
  else make_owner(holder, addr, 0, what);
  hold_requests(holder);
  check(caches[holder].request(EVICT, addr), {what, ": EVICT"});
  wait_cycles(20);

  since = port_edge;
  check(caches[reader].request(unique_read ? RD_UNIQUE : RD_SHARED, addr), {what, ": read"});
  wait_until_idle(reader, addr, 4000, what);
  if (variant == 2) expect_snoop(addr, SNP_INV, nodes_mask('{holder, other}), since, what);
  else expect_snoop(addr, unique_read ? SNP_INV : SNP_SHARE, node_bit(holder), since, what);
  check(rsp_in_edge(holder, SNP_ACK, addr, since, line) > 0 && !line, {
        what, ": the evicting cache answers without data"});
  expect_response(reader, unique_read ? DATA_E : DATA_S, what);

  release_requests(holder);
  wait_quiet(4000, what);
  expect_response(holder, EVICT_ACK, what);
  if (unique_read) probe_state(addr, DIR_X, node_bit(reader), what);
  else probe_state(addr, DIR_S, node_bit(reader), what);
endtask

// the second of two upgrades finds its copy gone and is served as RD_UNIQUE
task automatic race_clean_unique(string what);  /*verilator no_inline_task*/
  bit [39:0] addr = fresh_line(3 + 5 * row_count++);
  int loser = take_node();
  int winner = take_node();
  bit [511:0] stored;
  longint since;

  $display("race: %s", what);
  make_shared('{loser, winner}, addr, what);
  hold_requests(loser);
  check(caches[loser].request(CLEAN_UNIQUE, addr), {what, ": first CLEAN_UNIQUE"});
  wait_cycles(20);

  since = port_edge;
  check(caches[winner].request(CLEAN_UNIQUE, addr), {what, ": second CLEAN_UNIQUE"});
  wait_until_idle(winner, addr, 4000, what);
  wait_model_free(addr, 4000, what);
  expect_response(winner, GRANT_E, what);
  expect_snoop(addr, SNP_INV, node_bit(loser), since, what);
  check(caches[loser].outstanding[addr].invalidated, {what, ": the held request lost its copy"});
  check(caches[winner].store(addr), {what, ": store after GRANT_E"});
  stored = truth.last_value(addr);

  since  = port_edge;
  release_requests(loser);
  wait_quiet(4000, what);
  expect_response(loser, DATA_E, what);
  expect_snoop(addr, SNP_INV, node_bit(winner), since, what);
  expect_memory(addr, since, 0, 1, what);
  check(caches[loser].data[addr] == stored, {what, ": DATA_E carries the winner's store"});
  probe_state(addr, DIR_X, node_bit(loser), what);
endtask

// a grant whose delivery or COMP_ACK is late: the next request's snoop waits for the COMP_ACK
task automatic race_grant_snoop(bit hold_in_network, string what);  /*verilator no_inline_task*/
  bit [39:0] addr = fresh_line(3 + 5 * row_count++);
  int first = take_node();
  int second = take_node();
  longint since = port_edge;
  longint comp_edge;
  longint snoop_edge;
  longint grant_stamp = -1;
  longint snoop_stamp = -1;
  bit line;

  $display("race: %s", what);
  if (hold_in_network) net_ctl.hold(CLS_RSP, HOME, first);
  else caches[first].hold_comp = 1'b1;
  check(caches[first].request(RD_UNIQUE, addr), {what, ": first RD_UNIQUE"});
  wait_port(PORT_RSP, addr, since, 1, 2000);
  check(caches[second].request(RD_UNIQUE, addr), {what, ": second RD_UNIQUE"});
  wait_cycles(300);
  expect_count({what, ": snoops before the first COMP_ACK"}, PORT_SNP_OFFER, addr, since, 0);
  check_value({what, ": snoops at the first cache before its grant"}, caches[first].snp_log.size(),
              0);

  if (hold_in_network) net_ctl.release_pair(CLS_RSP, HOME, first);
  caches[first].hold_comp = 1'b0;
  caches[first].release_comp();
  wait_quiet(4000, what);
  expect_response(second, DATA_E, what);
  comp_edge  = rsp_in_edge(first, COMP_ACK, addr, since, line);
  snoop_edge = first_port(PORT_SNP_OFFER, addr, since);
  check(comp_edge > 0 && snoop_edge > comp_edge, $sformatf(
        "%s: snoop offered at %0d, COMP_ACK accepted at %0d", what, snoop_edge, comp_edge));
  foreach (caches[first].rsp_log[i]) begin
    if (caches[first].rsp_log[i].addr == addr) grant_stamp = caches[first].rsp_log[i].stamp;
  end
  foreach (caches[first].snp_log[i]) begin
    if (caches[first].snp_log[i].addr == addr) snoop_stamp = caches[first].snp_log[i].stamp;
  end
  check(grant_stamp >= 0 && snoop_stamp > grant_stamp, {
        what, ": the cache sees its grant before the snoop"});
endtask

// requests of several caches for one line, served in the order of acceptance
task automatic race_same_line(int ops[$], string what);  /*verilator no_inline_task*/
  bit [39:0] addr = fresh_line(3 + 5 * row_count++);
  int nodes[$];
  longint since = port_edge;

  $display("race: %s", what);
  foreach (ops[i]) begin
    nodes.push_back(take_node());
    hold_requests(nodes[i]);
    check(caches[nodes[i]].request(ops[i], addr), $sformatf("%s: request %0d", what, i));
  end
  wait_cycles(20);
  between_edges();
  foreach (nodes[i]) release_requests(nodes[i]);
  wait_quiet(6000, what);
  check_served_in_order(addr, since, ops.size(), what);
endtask

// the SNP_INV of a back-invalidation takes the copy of a held CLEAN_UNIQUE
task automatic race_clean_unique_victim(string what);  /*verilator no_inline_task*/
  bit [39:0] lines[$];
  bit [39:0] busy[$];
  bit [39:0] victim;
  bit [39:0] addr;
  bit [39:0] miss = '0;
  int set = 201;
  int loser = 2;
  int sharer = 3;
  int owner = 4;
  int missing = 5;
  longint since;

  $display("race: %s", what);
  fresh_start(what);
  addr = fresh_line(set);
  make_shared('{loser, sharer}, addr, what);
  void'(shadow_allocate(addr, busy));
  lines.push_back(addr);
  for (int way = 1; way < WAYS; way++) begin
    lines.push_back(fresh_line(set));
    make_owner(owner, lines[way], 0, what);
    void'(shadow_allocate(lines[way], busy));
  end

  hold_requests(loser);
  check(caches[loser].request(CLEAN_UNIQUE, addr), {what, ": CLEAN_UNIQUE"});
  wait_cycles(20);
  since  = port_edge;
  miss   = fresh_line(set);
  victim = shadow_allocate(miss, busy);
  check_value({what, ": the shadow picks the shared line"}, victim, addr);
  check(caches[missing].request(RD_SHARED, miss), {what, ": miss"});
  wait_line_done(miss, 4000, what);
  wait_model_free(addr, 4000, what);
  expect_snoop(addr, SNP_INV, nodes_mask('{loser, sharer}), since, what);
  expect_memory(addr, since, 0, 0, what);
  check(caches[loser].outstanding[addr].invalidated, {what, ": the held request lost its copy"});

  since = port_edge;
  busy.delete();
  victim = shadow_allocate(addr, busy);
  release_requests(loser);
  wait_quiet(4000, what);
  expect_response(loser, DATA_E, what);
  expect_snoop(victim, SNP_INV, node_bit(owner), since, {what, ", way taken again"});
  expect_memory(addr, since, 1, 0, what);
  expect_counter(CNT_BACK_INVALS, 2, {what, ": BACK_INVALS"});
  probe_state(addr, DIR_X, node_bit(loser), what);
endtask

// a request for a line that is being back-invalidated waits, then misses and reads memory
task automatic race_line_in_back_invalidation(string what);  /*verilator no_inline_task*/
  bit [39:0] lines[$];
  bit [39:0] busy[$];
  bit [39:0] victim;
  bit [39:0] miss;
  bit [511:0] stored;
  int set = 77;
  int owner = 6;
  int others = 7;
  int missing = 8;
  int reader = 9;
  longint since;
  longint write_done;
  longint read_edge;
  bit [31:0] value;

  $display("race: %s", what);
  fresh_start(what);
  fill_set_in_order(lines, set, '{owner, others}, 1'b1, what);
  stored = truth.last_value(lines[0]);
  caches[owner].hold_acks = 1'b1;

  since = port_edge;
  miss = fresh_line(set);
  victim = shadow_allocate(miss, busy);
  check_value({what, ": the shadow picks way 0"}, victim, lines[0]);
  check(caches[missing].request(RD_UNIQUE, miss), {what, ": miss"});
  wait_until_snooped(owner, lines[0], 2000);
  wait_until_idle(missing, miss, 4000, what);
  expect_snoop(lines[0], SNP_INV, node_bit(owner), since, what);

  check(caches[reader].request(RD_SHARED, lines[0]), {what, ": read of the victim"});
  wait_cycles(300);
  check_value({what, ": outputs for line 0 besides its snoop"}, count_outputs(lines[0], since), 1);
  check(caches[reader].outstanding.exists(lines[0]), {what, ": the read waits"});

  victim = shadow_allocate(lines[0], busy);
  caches[owner].hold_acks = 1'b0;
  caches[owner].release_acks();
  wait_quiet(4000, what);
  expect_response(reader, DATA_E, what);
  check(caches[reader].data[lines[0]] == stored, {what, ": the read returns the owner's data"});
  write_done = first_port(PORT_WRITE_DONE, lines[0], since);
  read_edge  = first_port(PORT_READ_OFFER, lines[0], since);
  check(write_done > 0 && read_edge > write_done, $sformatf(
        "%s: read offered at %0d, write answered at %0d", what, read_edge, write_done));
  expect_memory(lines[0], since, 1, 1, what);
  expect_snoop(victim, SNP_INV, node_bit(others), since, {what, ", way taken again"});
  expect_counter(CNT_BACK_INVALS, 2, {what, ": BACK_INVALS"});
  read_counter(CNT_RETRIES, value);
  check_value({what, ": RETRIES"}, value, 1);
endtask

// a WRITE_BACK whose line becomes the victim before its lookup
task automatic race_write_back_victim(string what);  /*verilator no_inline_task*/
  bit [39:0] lines[$];
  bit [39:0] busy[$];
  bit [39:0] miss;
  bit [511:0] stored;
  int set = 90;
  int owner = 10;
  int others = 11;
  int missing = 12;
  longint since;
  bit line;

  $display("race: %s", what);
  fresh_start(what);
  fill_set_in_order(lines, set, '{owner, others}, 1'b1, what);
  stored = truth.last_value(lines[0]);
  hold_requests(owner);
  check(caches[owner].request(WRITE_BACK, lines[0]), {what, ": WRITE_BACK"});
  wait_cycles(20);

  since = port_edge;
  miss  = fresh_line(set);
  check_value({what, ": the shadow picks way 0"}, shadow_allocate(miss, busy), lines[0]);
  check(caches[missing].request(RD_SHARED, miss), {what, ": miss"});
  wait_line_done(miss, 4000, what);
  wait_model_free(lines[0], 4000, what);
  expect_snoop(lines[0], SNP_INV, node_bit(owner), since, what);
  check(rsp_in_edge(owner, SNP_ACK, lines[0], since, line) > 0 && line, {
        what, ": the write-back buffer answers with the data"});
  expect_memory(lines[0], since, 0, 1, what);
  check(memories[HOME].read(lines[0]) == stored, {what, ": memory holds the data"});

  since = port_edge;
  release_requests(owner);
  wait_quiet(4000, what);
  expect_response(owner, WB_GO, what);
  check(rsp_in_edge(owner, WB_DATA, lines[0], since, line) > 0 && !line, {
        what, ": the later WB_DATA carries no data"});
  expect_memory(lines[0], since, 0, 0, {what, ", after the WRITE_BACK"});
  expect_counter(CNT_BACK_INVALS, 1, {what, ": BACK_INVALS"});
endtask

// A WRITE_BACK looked up first leaves its way invalid at the lookup, so a miss of the set that
// comes while the WB_DATA is held takes that way without a back-invalidation.
task automatic race_write_back_first(string what);  /*verilator no_inline_task*/
  bit [39:0] lines[$];
  bit [39:0] miss;
  int set = 130;
  int owner = 13;
  int others = 14;
  int missing = 15;
  longint since;

  $display("race: %s", what);
  fresh_start(what);
  fill_set_in_order(lines, set, '{owner, others}, 1'b1, what);
  caches[owner].hold_wb = 1'b1;
  since = port_edge;
  check(caches[owner].request(WRITE_BACK, lines[0]), {what, ": WRITE_BACK"});
  wait_until_idle(owner, lines[0], 4000, what);
  miss = fresh_line(set);
  serve(missing, RD_SHARED, miss, what);
  expect_response(missing, DATA_E, what);
  expect_count({what, ": snoops, WB_DATA held"}, PORT_SNP_OFFER, ANY_LINE, since, 0);
  caches[owner].hold_wb = 1'b0;
  caches[owner].release_wb();
  wait_quiet(4000, what);
  expect_memory(lines[0], since, 0, 1, what);
  expect_counter(CNT_BACK_INVALS, 0, {what, ": BACK_INVALS"});
endtask

task automatic test_races();  /*verilator no_inline_task*/
  start_directed(150000);

  race_write_back(1'b0, "WRITE_BACK against SNP_INV");
  race_write_back(1'b1, "WRITE_BACK against SNP_SHARE");
  race_evict(0, "EVICT from E against SNP_INV");
  race_evict(1, "EVICT from E against SNP_SHARE");
  race_evict(2, "EVICT from S against SNP_INV");
  race_clean_unique("CLEAN_UNIQUE against an earlier SNP_INV");
  race_grant_snoop(1'b1, "grant held in the network, then a snoop");
  race_grant_snoop(1'b0, "COMP_ACK held in the cache, then a snoop");
  race_same_line('{RD_UNIQUE, RD_UNIQUE, RD_UNIQUE, RD_UNIQUE}, "four RD_UNIQUE of one line");
  race_same_line('{RD_SHARED, RD_SHARED, RD_UNIQUE, RD_SHARED}, "mixed reads of one line");
  race_same_line('{RD_SHARED, RD_UNIQUE}, "two reads of one line");
  check_registers_idle();

  race_clean_unique_victim("CLEAN_UNIQUE against a back-invalidation");
  race_line_in_back_invalidation("request for a line being back-invalidated");
  race_write_back_victim("WRITE_BACK of a line that becomes the victim");
  race_write_back_first("WRITE_BACK looked up before the miss");
  finish_directed("races");
endtask
