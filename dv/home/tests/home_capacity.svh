// full sets, reserved entries, a full transaction table and a full intake queue

// caches in order, the home's node and the probe caches left out
function automatic void pick_nodes(int count, ref int nodes[$]);
  nodes.delete();
  for (int n = 1; n < NODES && nodes.size() < count; n++) begin
    if (n != HOME && n != PROBE_A && n != PROBE_B) nodes.push_back(n);
  end
endfunction

function automatic void take_from(ref int pool[$], input int count, ref int nodes[$]);
  nodes.delete();
  repeat (count) nodes.push_back(pool.pop_front());
endfunction

task automatic wait_granted(int nodes[$], int budget, string what);  /*verilator no_inline_task*/
  int waited = 0;
  bit busy = 1'b1;
  while (busy && waited < budget) begin
    @(posedge clk);
    waited++;
    busy = 1'b0;
    foreach (nodes[i]) if (caches[nodes[i]].outstanding.size() != 0) busy = 1'b1;
  end
  check(!busy, $sformatf("%s: requests unanswered after %0d cycles", what, budget));
endtask

function automatic int lowest_grant(int nodes[$], bit [39:0] lines[$], bit highest = 1'b0);
  int chosen = 0;
  foreach (nodes[i]) begin
    int index = grant_index(nodes[i], lines[i]);
    int best = grant_index(nodes[chosen], lines[chosen]);
    if (highest ? index > best : index < best) chosen = i;
  end
  return chosen;
endfunction

// Every way of one set held by a transaction whose COMP_ACK is held: a further miss sends
// nothing until one of them completes, then back-invalidates that holder's line.
task automatic hold_every_way(int set, ref int holders[$], ref bit [39:0] lines[$],
                              input string what);  /*verilator no_inline_task*/
  lines.delete();
  foreach (holders[i]) begin
    lines.push_back(fresh_line(set));
    caches[holders[i]].hold_comp = 1'b1;
    check(caches[holders[i]].request(RD_UNIQUE, lines[i]), {what, ": holder request"});
  end
  wait_granted(holders, 4000, {what, ": holders"});
  wait_cycles(20);
endtask

task automatic release_holder(int node);  /*verilator no_inline_task*/
  caches[node].hold_comp = 1'b0;
  caches[node].release_comp();
endtask

task automatic test_ways_held();  /*verilator no_inline_task*/
  int pool[$];
  int holders[$];
  int waiting[$];
  bit [39:0] lines[$];
  bit [39:0] misses[$];
  int set = 150;
  int released;
  int lowest;
  int second_misses = 2;
  longint since;
  bit [31:0] value;

  void'($value$plusargs("SECOND_MISSES=%d", second_misses));
  start_directed(60000);
  pick_nodes(60, pool);
  take_from(pool, WAYS, holders);
  take_from(pool, 1, waiting);
  hold_every_way(set, holders, lines, "ways_held");
  expect_status(WAYS, 0, 0, "ways_held: every way held");

  since = port_edge;
  misses.push_back(fresh_line(set));
  check(caches[waiting[0]].request(RD_SHARED, misses[0]), "ways_held: miss");
  wait_cycles(300);
  check_value("ways_held: outputs while every way is held", count_outputs(ANY_LINE, since), 0);
  check(caches[waiting[0]].outstanding.exists(misses[0]), "ways_held: the miss waits");
  expect_status(WAYS + 1, 0, 0, "ways_held: miss waiting");
  expect_counter(CNT_RETRIES, 1, "ways_held: RETRIES after one wait");

  // any holder that completes lets the miss in; the highest index is released
  released = lowest_grant(holders, lines, 1'b1);
  since = port_edge;
  release_holder(holders[released]);
  wait_granted(waiting, 500, "ways_held: miss after the highest-index holder completes");
  if (caches[waiting[0]].outstanding.exists(misses[0])) begin
    lowest = lowest_grant(holders, lines);
    $display("ways_held: the miss still waits; the lowest-index holder is released too");
    release_holder(holders[lowest]);
    wait_granted(waiting, 500, "ways_held: miss after the lowest-index holder completes");
  end
  wait_model_free(misses[0], 500, "ways_held: miss");
  wait_model_free(lines[released], 500, "ways_held: back-invalidation");
  expect_response(waiting[0], DATA_E, "ways_held: miss");
  expect_snoop(lines[released], SNP_INV, node_bit(holders[released]), since,
               "ways_held: back-invalidation of the freed way");
  expect_count("ways_held: snoops", PORT_SNP_OFFER, ANY_LINE, since, 1);
  expect_counter(CNT_RETRIES, 1, "ways_held: RETRIES after the miss");
  expect_counter(CNT_BACK_INVALS, 1, "ways_held: BACK_INVALS");
  foreach (holders[i]) release_holder(holders[i]);
  wait_quiet(4000, "ways_held: first set released");

  // Two misses wait on a second set. The lowest-index holder completes: one miss takes its way,
  // and once that miss completes the other takes the way of the first.
  take_from(pool, WAYS, holders);
  take_from(pool, second_misses, waiting);
  hold_every_way(set + 1, holders, lines, "ways_held, second set");
  since = port_edge;
  foreach (waiting[i]) begin
    misses.push_back(fresh_line(set + 1));
    check(caches[waiting[i]].request(RD_SHARED, misses[$]), "ways_held: second set miss");
  end
  wait_cycles(300);
  check_value("ways_held: outputs while two misses wait", count_outputs(ANY_LINE, since), 0);
  lowest = lowest_grant(holders, lines);
  since  = port_edge;
  release_holder(holders[lowest]);
  wait_granted(waiting, 1000, "ways_held: both misses after one holder completes");
  wait_cycles(100);
  expect_count("ways_held: back-invalidations for two misses", PORT_SNP, ANY_LINE, since, 2);
  expect_count("ways_held: the freed way goes first", PORT_SNP, lines[lowest], since, 1);
  check_value("ways_held: then the line of the first miss", count_port(PORT_SNP, misses[1], since
              ) + count_port(PORT_SNP, misses[2], since), 1);
  read_counter(CNT_RETRIES, value);
  check(value >= 3, $sformatf("ways_held: RETRIES %0d, at least one per wait", value));

  foreach (holders[i]) release_holder(holders[i]);
  finish_directed("ways_held");
endtask

// Back-invalidations whose owners hold their acks, and requests whose COMP_ACKs are held, fill
// all 32 entries; a miss that needs a back-invalidation waits for an entry.
task automatic fill_entries(int binvs, ref int owners[$], ref int holders[$],
                            ref bit [39:0] held_lines[$], ref int last_set,
                            input bit hold_in_network,
                            input string what);  /*verilator no_inline_task*/
  int pool[$];
  int triggers[$];
  bit [39:0] lines[$];
  int fillers[$];
  int base_set = 20;

  pick_nodes(60, pool);
  take_from(pool, binvs + 1, owners);
  take_from(pool, binvs, triggers);
  take_from(pool, REQ_ENTRIES + BINV_ENTRIES - 1 - binvs, holders);

  // binvs + 1 full sets, each owned by one cache
  for (int way = 0; way < WAYS; way++) begin
    foreach (owners[j]) lines.push_back(fresh_line(base_set + 3 * j));
  end
  fill_lines(owners, lines, RD_UNIQUE, {what, ": fill"});
  last_set = base_set + 3 * binvs;

  // one miss per full set but the last; the back-invalidations stay open
  foreach (owners[j]) caches[owners[j]].hold_acks = 1'b1;
  foreach (triggers[j]) begin
    check(caches[triggers[j]].request(RD_SHARED, fresh_line(base_set + 3 * j)), {what, ": trigger"
          });
  end
  wait_granted(triggers, 4000, {what, ": triggers"});
  foreach (triggers[j]) wait_until_any_snoop(owners[j], 2000, {what, ": back-invalidation"});

  // requests held open on sets of their own
  held_lines.delete();
  foreach (holders[k]) begin
    held_lines.push_back(fresh_line(180 + k));
    if (hold_in_network) net_ctl.hold(CLS_RSP, holders[k], HOME);
    else caches[holders[k]].hold_comp = 1'b1;
    check(caches[holders[k]].request(RD_SHARED, held_lines[k]), {what, ": holder"});
  end
  wait_granted(holders, 4000, {what, ": holders"});
  wait_cycles(20);
endtask

task automatic test_binv_entries();  /*verilator no_inline_task*/
  int binvs = BINV_ENTRIES;
  int owners[$];
  int holders[$];
  bit [39:0] held_lines[$];
  int last_set;
  int misser;
  bit [39:0] miss;
  longint since;
  port_event_t snoops[$];
  bit [31:0] retries_before;

  void'($value$plusargs("BINVS=%d", binvs));
  start_directed(60000);
  fill_entries(binvs, owners, holders, held_lines, last_set, 1'b0, "binv_entries");
  misser = PROBE_A;
  expect_status(ENTRIES - 1, binvs, 0, "binv_entries: one entry left");
  expect_counter(CNT_BACK_INVALS, binvs, "binv_entries: BACK_INVALS");

  // triggers sent together may already have waited for entries
  read_counter(CNT_RETRIES, retries_before);

  since = port_edge;
  miss  = fresh_line(last_set);
  check(caches[misser].request(RD_SHARED, miss), "binv_entries: miss");
  wait_cycles(300);
  check_value("binv_entries: outputs while no entry is free", count_outputs(ANY_LINE, since), 0);
  check(caches[misser].outstanding.exists(miss), "binv_entries: the miss waits");
  expect_status(ENTRIES, binvs, 0, "binv_entries: every entry in use");
  expect_counter(CNT_RETRIES, retries_before + 1, "binv_entries: RETRIES after the wait");

  // one held request completes and frees its entry
  since = port_edge;
  caches[holders[0]].hold_comp = 1'b0;
  caches[holders[0]].release_comp();
  wait_granted('{misser}, 500, "binv_entries: miss after an entry is freed");
  wait_model_free(miss, 500, "binv_entries: miss");
  expect_response(misser, DATA_E, "binv_entries: miss");
  find_port(PORT_SNP, ANY_LINE, since, snoops);
  check_value("binv_entries: snoops after the entry is freed", snoops.size(), 1);
  if (snoops.size() == 1) begin
    check_value("binv_entries: back-invalidation of the last set", shadow_set(snoops[0].addr),
                last_set % SETS);
    check_value("binv_entries: back-invalidation mask", snoops[0].mask, node_bit(owners[binvs]));
  end
  expect_status(ENTRIES - 1, binvs + 1, 0, "binv_entries: after the miss");
  expect_counter(CNT_RETRIES, retries_before + 1, "binv_entries: RETRIES after the miss");
  expect_counter(CNT_BACK_INVALS, binvs + 1, "binv_entries: BACK_INVALS after the miss");
  finish_directed("binv_entries");
endtask

// 24 requests held open; more wait in the intake queue while REQ receive stays ready
task automatic test_table_full();  /*verilator no_inline_task*/
  int pool[$];
  int holders[$];
  int others[$];
  int sharers[$];
  bit [39:0] lines[$];
  bit [39:0] common;
  int ops[4] = '{RD_SHARED, RD_SHARED, RD_UNIQUE, RD_SHARED};
  longint since;
  longint waiting_since;

  start_directed(40000);
  pick_nodes(60, pool);
  take_from(pool, REQ_ENTRIES / MAX_OUT, holders);
  take_from(pool, 4, others);
  take_from(pool, 4, sharers);

  foreach (holders[i]) caches[holders[i]].hold_comp = 1'b1;
  for (int k = 0; k < REQ_ENTRIES; k++) begin
    lines.push_back(fresh_line(5 * k));
    check(caches[holders[k%holders.size()]].request(RD_SHARED, lines[k]), "table_full: holder");
  end
  wait_granted(holders, 4000, "table_full: holders");
  wait_cycles(20);
  expect_status(REQ_ENTRIES, 0, 0, "table_full: table full");

  since  = port_edge;
  common = fresh_line(7);
  foreach (others[i]) begin
    lines.push_back(fresh_line(130 + 5 * i));
    check(caches[others[i]].request(RD_UNIQUE, lines[$]), "table_full: waiting request");
  end
  foreach (sharers[i]) check(caches[sharers[i]].request(ops[i], common), "table_full: common line");
  wait_cycles(300);
  waiting_since = since;
  expect_count("table_full: requests accepted", PORT_REQ, ANY_LINE, since, 8);
  expect_count("table_full: REQ refused", PORT_REQ_REFUSED, ANY_LINE, since, 0);
  check_value("table_full: outputs while the table is full", count_outputs(ANY_LINE, since), 0);
  expect_status(REQ_ENTRIES, 0, 8, "table_full: eight in the intake queue");

  foreach (holders[i]) begin
    caches[holders[i]].hold_comp = 1'b0;
    caches[holders[i]].release_comp();
  end
  wait_quiet(6000, "table_full: release");
  foreach (others[i]) expect_response(others[i], DATA_E, "table_full: waiting request");
  check_served_in_order(common, waiting_since, 4, "table_full: common line");
  expect_status(0, 0, 0, "table_full: idle");
  finish_directed("table_full");
endtask

// Every cache at MAX_OUT while the home cannot send: REQ receive stays ready. Requests beyond
// MAX_OUT then fill the intake queue to 64 * MAX_OUT, and only then is a REQ refused.
task automatic test_intake_full();  /*verilator no_inline_task*/
  int pool[$];
  int count = 0;
  int extra = 3;
  bit [39:0] extra_lines[$];
  longint since;
  longint full_edge;
  longint refused_edge;
  bit [31:0] value;
  int intake;
  int entries;

  start_directed(40000);
  net_ctl.zero_delay = 1'b0;
  net_ctl.delay_min = 0;
  net_ctl.delay_max = 0;
  net_ctl.long_percent = 0;
  net_ctl.send_ready_percent = 100;
  net_ctl.home_send_ready_percent = 0;
  memories[HOME].ready_percent = 0;
  wait_cycles(4);

  since = port_edge;
  foreach (caches[n]) begin
    if (caches[n] == null) continue;
    for (int k = 0; k < MAX_OUT; k++) begin
      check(caches[n].request(RD_SHARED, fresh_line(count)), "intake_full: request");
      count++;
    end
  end
  wait_port(PORT_REQ, ANY_LINE, since, count, 2000);
  wait_cycles(50);
  check_value("intake_full: requests accepted at MAX_OUT", count_port(PORT_REQ, ANY_LINE, since),
              count);
  expect_count("intake_full: REQ refused at MAX_OUT", PORT_REQ_REFUSED, ANY_LINE, since, 0);
  expect_status(REQ_ENTRIES, 0, count - REQ_ENTRIES, "intake_full: every cache at MAX_OUT");

  // requests beyond MAX_OUT, up to the limit of the intake queue and one more
  agents.home[0].monitor.intake_may_fill = 1'b1;
  extra = 64 * MAX_OUT - (count - REQ_ENTRIES) + 1;
  for (int k = 0; k < extra; k++) begin
    extra_lines.push_back(fresh_line(count + k));
    caches[1+k%8].raw_request(RD_SHARED, extra_lines[k], HOME);
  end
  wait_cycles(200);
  expect_count("intake_full: accepted beyond MAX_OUT", PORT_REQ, ANY_LINE, since,
               count + extra - 1);
  full_edge = last_port(PORT_REQ, ANY_LINE, since);
  refused_edge = first_port(PORT_REQ_REFUSED, ANY_LINE, since);
  check(refused_edge > full_edge, $sformatf(
        "intake_full: first REQ refused at %0d, the queue filled at %0d", refused_edge, full_edge));
  read_status(value);
  entries = value[13:8];
  intake  = value[31:24];
  check_value("intake_full: STATUS intake occupancy when full", intake, 64 * MAX_OUT);
  check_value("intake_full: STATUS entries when full", entries, REQ_ENTRIES);
  check(count_port(PORT_REQ_REFUSED, ANY_LINE, full_edge) > 100,
        "intake_full: the last REQ waits while the queue is full");

  // the home may send again
  quiet_environment();
  wait_quiet(20000, "intake_full: release");
  agents.home[0].monitor.intake_may_fill = 1'b0;
  check_value("intake_full: every request accepted", count_port(PORT_REQ, ANY_LINE, since),
              count + extra);
  expect_status(0, 0, 0, "intake_full: idle");
  finish_directed("intake_full");
endtask
