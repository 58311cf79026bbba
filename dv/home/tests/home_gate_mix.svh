// each request type, one back-invalidation and one error, short enough for a netlist run
task automatic test_gate_mix();  /*verilator no_inline_task*/
  bit [39:0] addr;
  bit [39:0] lines[$];
  bit [39:0] busy[$];
  bit [39:0] victim;
  bit [511:0] stored;
  int set = 37;
  int owner = 21;
  longint since;

  start_directed(40000);

  // request types on one line, then EVICT on another
  addr = fresh_line(5);
  complete_request(1, RD_SHARED, addr, "gate_mix RD_SHARED, I");
  expect_response(1, DATA_E, "gate_mix RD_SHARED, I");

  since = port_edge;
  complete_request(2, RD_SHARED, addr, "gate_mix RD_SHARED, X clean");
  expect_response(2, DATA_S, "gate_mix RD_SHARED, X clean");
  expect_snoop(addr, SNP_SHARE, node_bit(1), since, "gate_mix RD_SHARED, X clean");

  since = port_edge;
  complete_request(2, CLEAN_UNIQUE, addr, "gate_mix CLEAN_UNIQUE, S");
  expect_response(2, GRANT_E, "gate_mix CLEAN_UNIQUE, S");
  expect_snoop(addr, SNP_INV, node_bit(1), since, "gate_mix CLEAN_UNIQUE, S");
  check(caches[2].store(addr), "gate_mix store after GRANT_E");

  since  = port_edge;
  stored = truth.last_value(addr);
  complete_request(3, RD_UNIQUE, addr, "gate_mix RD_UNIQUE, X dirty");
  expect_response(3, DATA_E, "gate_mix RD_UNIQUE, X dirty");
  expect_snoop(addr, SNP_INV, node_bit(2), since, "gate_mix RD_UNIQUE, X dirty");
  check(caches[3].data[addr] == stored,
        "gate_mix RD_UNIQUE, X dirty: grant holds the owner's data");
  check(caches[3].store(addr), "gate_mix store after DATA_E");

  complete_request(3, WRITE_BACK, addr, "gate_mix WRITE_BACK, M");
  expect_response(3, WB_GO, "gate_mix WRITE_BACK, M");
  check(memories[HOME].read(addr) == truth.last_value(addr),
        "gate_mix WRITE_BACK data reaches memory");

  addr = fresh_line(6);
  complete_request(4, RD_UNIQUE, addr, "gate_mix RD_UNIQUE, I");
  expect_response(4, DATA_E, "gate_mix RD_UNIQUE, I");
  complete_request(4, EVICT, addr, "gate_mix EVICT, E");
  expect_response(4, EVICT_ACK, "gate_mix EVICT, E");

  // back-invalidation of a dirty victim in way 0
  fill_set_in_order(lines, set, '{owner}, 1'b1, "gate_mix set fill");
  stored = truth.last_value(lines[0]);
  since  = port_edge;
  miss_with_victim(22, fresh_line(set), busy, node_bit(owner), victim,
                   "gate_mix miss with a dirty victim");
  check_value("gate_mix victim is way 0", victim, lines[0]);
  expect_memory(lines[0], since, 0, 1, "gate_mix dirty victim");
  check(memories[HOME].read(lines[0]) == stored, "gate_mix memory holds the victim's data");
  expect_counter(CNT_BACK_INVALS, 1, "gate_mix BACK_INVALS");

  // reserved opcode
  addr = fresh_line(9);
  caches[5].raw_request(5, addr, HOME);
  expect_error_log(E_REQ_OPCODE, 5, 5, addr, "gate_mix REQ_OPCODE");
  expect_response(5, ERR, "gate_mix REQ_OPCODE");

  finish_directed("gate_mix");
endtask
