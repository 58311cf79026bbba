// an owner's refused read keeps its way from the victim choice until its ERR is sent

function automatic bit [63:0] holders_of(bit [39:0] addr);
  bit [63:0] mask = '0;
  foreach (caches[n]) begin
    if (caches[n] != null && (caches[n].state_of(addr) != ST_I || caches[n].busy_line(addr)))
      mask[n] = 1'b1;
  end
  return mask;
endfunction

function automatic int owner_of(bit [39:0] addr);
  foreach (caches[n]) begin
    if (caches[n] == null) continue;
    if (caches[n].state_of(addr) == ST_E || caches[n].state_of(addr) == ST_M) return n;
  end
  fail($sformatf("no cache owns 0x%010h", addr));
  return 0;
endfunction

// The ERR is offered but not taken, because RSP send stays stalled from before the request until
// release_rsp_send. The stall covers every response of the home, so grants wait with the ERR.
task automatic refuse_owner(int node, int op, bit [39:0] addr, output longint offered,
                            input string what);  /*verilator no_inline_task*/
  longint since = port_edge;
  port_event_t found[$];
  net_ctl.rsp_send_stalled[HOME] = 1'b1;
  wait_cycles(2);
  caches[node].raw_request(op, addr, HOME);
  wait_port(PORT_RSP_OFFER, addr, since, 1, 2000);
  find_port(PORT_RSP_OFFER, addr, since, found);
  offered = -1;
  if (found.size() != 1) begin
    fail($sformatf(
         "%s: %0d responses offered for 0x%010h, expected the ERR", what, found.size(), addr));
    return;
  end
  offered = found[0].stamp;
  check_value({what, ": response offered to the owner"}, found[0].node, node);
  check_value({what, ": response opcode"}, found[0].tag[7:5], ERR);
  wait_cycles(20);
  expect_count({what, ": responses taken while RSP send is stalled"}, PORT_RSP, ANY_LINE, since, 0);
endtask

task automatic release_rsp_send();  /*verilator no_inline_task*/
  net_ctl.rsp_send_stalled[HOME] = 1'b0;
endtask

// each way but one of a set held by a RD_UNIQUE whose COMP_ACK is held
task automatic hold_other_ways(int set, int free_way, ref int pool[$], ref int holders[$],
                               ref bit [39:0] held[$],
                               input string what);  /*verilator no_inline_task*/
  holders.delete();
  held.delete();
  for (int way = 0; way < WAYS; way++) begin
    if (way == free_way) continue;
    holders.push_back(pool.pop_front());
    held.push_back(shadow_line[set][way]);
    caches[holders[$]].hold_comp = 1'b1;
    check(caches[holders[$]].request(RD_UNIQUE, held[$]), {what, ": holder request"});
  end
  wait_granted(holders, 4000, {what, ": holders"});
  wait_cycles(20);
endtask

task automatic test_owner_victim();  /*verilator no_inline_task*/
  int pool[$];
  int owners[$];
  int holders[$];
  bit [39:0] lines[$];
  bit [39:0] held[$];
  bit [39:0] busy[$];
  bit [39:0] refused;
  bit [39:0] miss;
  bit [39:0] victim;
  bit [63:0] victim_holders;
  int set = 77;
  int owner;
  int reader;
  int released;
  longint offered;
  longint since;
  longint err_edge;
  bit [31:0] retries;

  start_directed(80000);
  pick_nodes(60, pool);
  take_from(pool, WAYS, owners);
  fill_set_in_order(lines, set, owners, 1'b0, "owner_victim fill");

  // one way held by the refused request, at the pointer
  refused = shadow_line[set][victim_pointer];
  owner   = owner_of(refused);
  refuse_owner(owner, RD_SHARED, refused, offered, "refused at the pointer");
  busy   = '{refused};
  miss   = fresh_line(set);
  victim = shadow_allocate(miss, busy);
  check(victim != refused && victim != ANY_LINE, "refused at the pointer: shadow victim");
  victim_holders = holders_of(victim);
  reader = pool.pop_front();
  since = port_edge;
  check(caches[reader].request(RD_SHARED, miss), "refused at the pointer: miss");
  wait_port(PORT_SNP, ANY_LINE, since, 1, 2000);
  wait_model_free(victim, 2000, "refused at the pointer: back-invalidation");
  expect_snoop(victim, SNP_INV, victim_holders, since, "refused at the pointer: victim");
  expect_count("refused at the pointer: snoops", PORT_SNP_OFFER, ANY_LINE, since, 1);
  expect_no_snoop(refused, offered - 1, "refused at the pointer");
  expect_count("refused at the pointer: ERR still unsent", PORT_RSP, refused, offered - 1, 0);
  release_rsp_send();
  wait_until_idle(owner, refused, 2000, "refused at the pointer");
  wait_until_idle(reader, miss, 2000, "refused at the pointer: miss");
  expect_response(owner, ERR, "refused at the pointer");
  expect_response(reader, DATA_E, "refused at the pointer: miss");
  check(caches[owner].state_of(refused) == ST_E, "refused at the pointer: owner keeps its line");
  expect_error_log(E_REQ_OWNER, owner, RD_SHARED, refused, "refused at the pointer");
  probe_state(refused, DIR_X, node_bit(owner), "refused at the pointer");
  wait_quiet(4000, "refused at the pointer");

  // Every other way is held as well. The miss waits until one holder is released and takes its
  // way, while the ERR is still unsent.
  read_counter(CNT_RETRIES, retries);
  refused = shadow_line[set][victim_pointer];
  owner   = owner_of(refused);
  hold_other_ways(set, victim_pointer, pool, holders, held, "every way held");
  refuse_owner(owner, RD_UNIQUE, refused, offered, "every way held");
  miss   = fresh_line(set);
  reader = pool.pop_front();
  since  = port_edge;
  check(caches[reader].request(RD_SHARED, miss), "every way held: miss");
  wait_cycles(300);
  check_value("every way held: outputs while the miss waits", count_outputs(ANY_LINE, since), 0);
  check(caches[reader].outstanding.exists(miss), "every way held: the miss waits");

  released = 4;
  busy = held;
  busy.delete(released);
  busy.push_back(refused);
  victim = shadow_allocate(miss, busy);
  check_value("every way held: shadow victim is the released way", victim, held[released]);
  since = port_edge;
  release_holder(holders[released]);
  wait_port(PORT_SNP, ANY_LINE, since, 1, 2000);
  wait_model_free(victim, 2000, "every way held: back-invalidation");
  expect_snoop(victim, SNP_INV, node_bit(holders[released]), since,
               "every way held: victim is the released way");
  expect_count("every way held: snoops", PORT_SNP_OFFER, ANY_LINE, since, 1);
  expect_no_snoop(refused, offered - 1, "every way held");
  expect_count("every way held: ERR still unsent", PORT_RSP, refused, offered - 1, 0);
  release_rsp_send();
  wait_until_idle(owner, refused, 2000, "every way held");
  wait_until_idle(reader, miss, 2000, "every way held: miss");
  expect_response(owner, ERR, "every way held");
  expect_response(reader, DATA_E, "every way held: miss");
  check(caches[owner].state_of(refused) == ST_E, "every way held: owner keeps its line");
  foreach (holders[i]) release_holder(holders[i]);
  expect_error_log(E_REQ_OWNER, owner, RD_UNIQUE, refused, "every way held");
  expect_counter(CNT_RETRIES, retries + 1, "every way held: RETRIES");

  // The refused line is the only way not held, and dirty. The miss waits until the ERR is sent,
  // then back-invalidates the refused line.
  read_counter(CNT_RETRIES, retries);
  refused = shadow_line[set][(victim_pointer+5)%WAYS];
  owner   = owner_of(refused);
  check(caches[owner].store(refused), "held until the ERR: store by the owner");
  hold_other_ways(set, shadow_way(refused), pool, holders, held, "held until the ERR");
  refuse_owner(owner, CLEAN_UNIQUE, refused, offered, "held until the ERR");
  miss   = fresh_line(set);
  reader = pool.pop_front();
  since  = port_edge;
  check(caches[reader].request(RD_SHARED, miss), "held until the ERR: miss");
  wait_cycles(300);
  check_value("held until the ERR: outputs while the miss waits", count_outputs(ANY_LINE, since),
              0);

  busy   = held;
  victim = shadow_allocate(miss, busy);
  check_value("held until the ERR: shadow victim is the refused line", victim, refused);
  since = port_edge;
  release_rsp_send();
  wait_until_idle(owner, refused, 2000, "held until the ERR");
  wait_until_idle(reader, miss, 2000, "held until the ERR: miss");
  wait_model_free(refused, 2000, "held until the ERR: back-invalidation");
  expect_response(owner, ERR, "held until the ERR");
  expect_response(reader, DATA_E, "held until the ERR: miss");
  expect_snoop(refused, SNP_INV, node_bit(owner), since, "held until the ERR: victim");
  expect_count("held until the ERR: snoops", PORT_SNP_OFFER, ANY_LINE, since, 1);
  err_edge = first_port(PORT_RSP, refused, since);
  check(err_edge > 0 && first_port(PORT_SNP_OFFER, refused, since) > err_edge,
        "held until the ERR: the victim's snoop follows the ERR");
  expect_memory(refused, since, 0, 1, "held until the ERR: dirty victim");
  check(caches[owner].state_of(refused) == ST_I, "held until the ERR: owner invalidated");
  foreach (holders[i]) release_holder(holders[i]);
  expect_error_log(E_REQ_OWNER, owner, CLEAN_UNIQUE, refused, "held until the ERR");
  expect_counter(CNT_RETRIES, retries + 1, "held until the ERR: RETRIES");

  expect_counter(CNT_BACK_INVALS, 3, "owner_victim: BACK_INVALS");
  finish_directed("owner_victim");
endtask
