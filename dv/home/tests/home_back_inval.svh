// back-invalidations of clean and dirty victims, and the victim order from reset on

// a miss of the set, its victim as the shadow predicts it, and the victim's snoop
task automatic miss_with_victim(int node, bit [39:0] addr, bit [39:0] busy[$], bit [63:0] holders,
                                output bit [39:0] victim,
                                input string what);  /*verilator no_inline_task*/
  longint since = port_edge;
  victim = shadow_allocate(addr, busy);
  if (busy.size() == 0) complete_request(node, RD_SHARED, addr, what);
  else begin
    serve(node, RD_SHARED, addr, what);
    wait_model_free(addr, 4000, what);
    if (victim != ANY_LINE) wait_model_free(victim, 4000, what);
  end
  expect_response(node, DATA_E, what);
  if (victim == ANY_LINE) begin
    expect_count({what, ": snoops for an invalid way"}, PORT_SNP_OFFER, ANY_LINE, since, 0);
  end else begin
    expect_snoop(victim, SNP_INV, holders, since, what);
    expect_count({what, ": snoops"}, PORT_SNP_OFFER, ANY_LINE, since, 1);
  end
endtask

task automatic test_back_inval();  /*verilator no_inline_task*/
  bit [39:0] lines[$];
  bit [39:0] busy[$];
  bit [39:0] victim;
  bit [39:0] extra[$];
  bit [511:0] stored;
  int set = 37;
  int sharers[$] = '{2, 3, 4};
  int dirty_owner = 5;
  int owner = 6;
  int readers[$] = '{7, 8, 9, 10, 11, 12, 13, 14, 15, 16};
  int hold_reader = 17;
  longint since;
  bit line;
  bit [31:0] value;
  bit [31:0] targets_before;

  start_directed(60000);

  // way 0 shared by three caches, way 1 dirty, ways 2 to 7 clean in one owner
  lines.push_back(fresh_line(set));
  make_shared(sharers, lines[0], "clean victim setup");
  void'(shadow_allocate(lines[0], busy));
  lines.push_back(fresh_line(set));
  make_owner(dirty_owner, lines[1], 1, "dirty victim setup");
  void'(shadow_allocate(lines[1], busy));
  stored = truth.last_value(lines[1]);
  for (int way = 2; way < WAYS; way++) begin
    lines.push_back(fresh_line(set));
    make_owner(owner, lines[way], 0, "set fill");
    void'(shadow_allocate(lines[way], busy));
  end
  expect_counter(CNT_BACK_INVALS, 0, "set filled: BACK_INVALS");
  read_counter(CNT_TARGETS, targets_before);

  // clean victim: one SNP_INV to every sharer, memory untouched
  since = port_edge;
  extra.push_back(fresh_line(set));
  miss_with_victim(readers[0], extra[0], busy, nodes_mask(sharers), victim,
                   "miss with a shared victim");
  check_value("shared victim is way 0", victim, lines[0]);
  expect_memory(lines[0], since, 0, 0, "shared victim");
  foreach (sharers[i]) begin
    check(caches[sharers[i]].state_of(lines[0]) == ST_I, $sformatf(
          "shared victim: cache %0d invalidated", sharers[i]));
  end
  expect_counter(CNT_BACK_INVALS, 1, "shared victim: BACK_INVALS");
  expect_counter(CNT_TARGETS, targets_before + 3, "shared victim: SNOOP_TARGETS");

  // dirty victim: its data goes to memory and a later read returns it
  since = port_edge;
  extra.push_back(fresh_line(set));
  miss_with_victim(readers[1], extra[1], busy, node_bit(dirty_owner), victim,
                   "miss with a dirty victim");
  check_value("dirty victim is way 1", victim, lines[1]);
  check(rsp_in_edge(dirty_owner, SNP_ACK, lines[1], since, line) > 0 && line,
        "dirty victim: the owner answers with the data");
  expect_memory(lines[1], since, 0, 1, "dirty victim");
  check(memories[HOME].read(lines[1]) == stored, "dirty victim: memory holds the owner's data");
  expect_counter(CNT_BACK_INVALS, 2, "dirty victim: BACK_INVALS");

  since = port_edge;
  miss_with_victim(readers[2], lines[1], busy, node_bit(owner), victim,
                   "read of the dirty victim's line");
  check_value("read of the dirty victim's line takes way 2", victim, lines[2]);
  check(caches[readers[2]].data[lines[1]] == stored,
        "read of the dirty victim's line returns its data");
  expect_memory(lines[1], since, 1, 0, "read of the dirty victim's line");

  // an EVICT that empties a way: the next miss takes it and the pointer stays
  complete_request(owner, EVICT, lines[4], "EVICT of way 4");
  shadow_free(lines[4]);
  extra.push_back(fresh_line(set));
  miss_with_victim(readers[3], extra[2], busy, 0, victim, "miss with an invalid way");
  check_value("miss with an invalid way", victim, ANY_LINE);

  // a transaction on way 3 holds it, so the pointer passes it by
  caches[hold_reader].hold_comp = 1'b1;
  serve(hold_reader, RD_SHARED, lines[3], "read held on way 3");
  busy.push_back(lines[3]);
  extra.push_back(fresh_line(set));
  miss_with_victim(readers[4], extra[3], busy, node_bit(readers[3]), victim,
                   "miss while way 3 is held");
  check_value("held way 3 is passed by", victim, extra[2]);
  caches[hold_reader].hold_comp = 1'b0;
  caches[hold_reader].release_comp();
  wait_quiet(4000, "read held on way 3");
  busy.delete();

  // the pointer runs to way 7 and wraps
  for (int way = 5; way < WAYS + 2; way++) begin
    bit [63:0] holders;
    bit [39:0] expected = shadow_line[shadow_set(lines[0])][way%WAYS];
    holders = '0;
    foreach (caches[n]) begin
      if (caches[n] != null && caches[n].state_of(expected) != ST_I) holders[n] = 1'b1;
    end
    extra.push_back(fresh_line(set));
    miss_with_victim(readers[way], extra[$], busy, holders, victim, $sformatf(
                     "miss with the pointer at way %0d", way % WAYS));
    check_value($sformatf("victim at way %0d", way % WAYS), victim, expected);
  end

  // a WRITE_BACK that empties a way frees it at once
  complete_request(readers[2], WRITE_BACK, lines[1], "WRITE_BACK of way 2");
  shadow_free(lines[1]);
  extra.push_back(fresh_line(set));
  miss_with_victim(readers[9], extra[$], busy, 0, victim, "miss after a WRITE_BACK");
  check_value("miss after a WRITE_BACK", victim, ANY_LINE);

  // a way held in another set is free in this one: with the pointer at way p, the set after this
  // one gets lines in ways 0 to p, the last of them held open, and a miss here still takes way p
  begin
    bit [39:0] others[$];
    bit [39:0] expected;
    bit [63:0] holders;
    int pointer = victim_pointer;
    for (int way = 0; way <= pointer; way++) begin
      others.push_back(fresh_line(set + 1));
      check(shadow_allocate(others[way], busy) == ANY_LINE, "fill of the next set");
      if (way < pointer)
        complete_request(20 + way % 4, RD_SHARED, others[way], "fill of the next set");
    end
    caches[24].hold_comp = 1'b1;
    serve(24, RD_SHARED, others[pointer], "read held in the next set");
    expected = shadow_line[shadow_set(lines[0])][pointer];
    holders  = '0;
    foreach (caches[n]) begin
      if (caches[n] != null && caches[n].state_of(expected) != ST_I) holders[n] = 1'b1;
    end
    extra.push_back(fresh_line(set));
    // the held line is passed as busy so that the miss does not wait for the whole network
    miss_with_victim(25, extra[$], others[pointer:pointer], holders, victim, $sformatf(
                     "miss while way %0d of the next set is held", pointer));
    check_value("a way held in another set is not passed by", victim, expected);
    caches[24].hold_comp = 1'b0;
    caches[24].release_comp();
    wait_quiet(4000, "read held in the next set");
  end

  expect_counter(CNT_BACK_INVALS, 10, "back_inval: BACK_INVALS");
  read_counter(CNT_RETRIES, value);
  check_value("back_inval: RETRIES", value, 0);
  finish_directed("back_inval");
endtask
