// one error of each kind, each read back from the log and cleared
task automatic expect_error_log(int kind, int src, int op, bit [39:0] addr,
                                string what);  /*verilator no_inline_task*/
  bit [31:0] value;
  wait_quiet(3000, what);
  wait_cycles(LOG_DELAY + 4);
  reg_read(REG_ERR_STATUS, value);
  check_value({what, ": ERR_STATUS"}, value, 1 << kind);
  reg_read(REG_ERR_INFO, value);
  check_value({what, ": ERR_INFO"}, value, kind | (src << 8) | (op << 16));
  reg_read(REG_ERR_ADDR_LO, value);
  check_value({what, ": ERR_ADDR_LO"}, value, addr[31:0]);
  reg_read(REG_ERR_ADDR_HI, value);
  check_value({what, ": ERR_ADDR_HI"}, value, addr[39:32]);
  clear_errors();
  reg_read(REG_ERR_STATUS, value);
  check_value({what, ": ERR_STATUS after the clear"}, value, 0);
  reg_read(REG_ERR_INFO, value);
  check_value({what, ": ERR_INFO after the clear"}, value, 0);
  reg_read(REG_ERR_ADDR_LO, value);
  check_value({what, ": ERR_ADDR_LO after the clear"}, value, 0);
endtask

function automatic int snoop_index(int node, bit [39:0] addr);
  for (int i = caches[node].snp_log.size() - 1; i >= 0; i--) begin
    if (caches[node].snp_log[i].addr == addr) return caches[node].snp_log[i].tag[4:0];
  end
  fail($sformatf("cache %0d saw no snoop of 0x%010h", node, addr));
  return 0;
endfunction

function automatic int grant_index(int node, bit [39:0] addr);
  for (int i = caches[node].rsp_log.size() - 1; i >= 0; i--) begin
    if (caches[node].rsp_log[i].addr == addr) return caches[node].rsp_log[i].tag[4:0];
  end
  fail($sformatf("cache %0d saw no response for 0x%010h", node, addr));
  return 0;
endfunction

task automatic wait_until_snooped(int node, bit [39:0] addr,
                                  int budget);  /*verilator no_inline_task*/
  int waited = 0;
  bit seen = 1'b0;
  while (!seen && waited < budget) begin
    @(posedge clk);
    waited++;
    foreach (caches[node].snp_log[i]) if (caches[node].snp_log[i].addr == addr) seen = 1'b1;
  end
  check(seen, $sformatf("cache %0d: no snoop of 0x%010h in %0d cycles", node, addr, budget));
endtask

task automatic wait_until_granted(int node, bit [39:0] addr,
                                  int budget);  /*verilator no_inline_task*/
  int waited = 0;
  while (caches[node].outstanding.exists(
      addr
  ) && waited < budget) begin
    @(posedge clk);
    waited++;
  end
  check(!caches[node].outstanding.exists(addr), $sformatf(
        "cache %0d: no answer for 0x%010h in %0d cycles", node, addr, budget));
endtask

task automatic test_errors();  /*verilator no_inline_task*/
  bit [39:0] lines[$];
  bit [39:0] wrong;
  int index;

  for (int i = 0; i < 8; i++)
    lines.push_back(system.line_addr(40'(2000 + 31 * i) << 3, 9 + 21 * i));

  // REQ_OPCODE: reserved opcodes 5 to 7
  caches[3].raw_request(5, lines[0], HOME);
  expect_error_log(E_REQ_OPCODE, 3, 5, lines[0], "REQ_OPCODE");
  expect_response(3, ERR, "REQ_OPCODE");
  caches[4].raw_request(7, lines[0], HOME, 9);
  expect_error_log(E_REQ_OPCODE, 4, 7, lines[0], "REQ_OPCODE 7 with an index");

  // REQ_SLICE: the home keeps slice 1 of two, the line is in slice 0
  reg_write(REG_SLICE, 32'h11);
  caches[5].raw_request(RD_UNIQUE, lines[1], HOME);
  expect_error_log(E_REQ_SLICE, 5, RD_UNIQUE, lines[1], "REQ_SLICE");
  expect_response(5, ERR, "REQ_SLICE");
  reg_write(REG_SLICE, 32'h0);

  // REQ_OWNER: the owner asks again; the directory keeps it
  serve(6, RD_UNIQUE, lines[2], "owner's first request");
  wait_quiet(2000, "owner's first request");
  caches[6].raw_request(RD_SHARED, lines[2], HOME);
  expect_error_log(E_REQ_OWNER, 6, RD_SHARED, lines[2], "REQ_OWNER");
  expect_response(6, ERR, "REQ_OWNER");
  check(caches[6].state_of(lines[2]) == ST_E, "owner keeps its line after ERR");
  serve(7, RD_SHARED, lines[2], "RD_SHARED after a refused request");
  expect_response(7, DATA_S, "directory unchanged by the refused request");

  // RSP_OPCODE: reserved response opcode
  caches[8].raw_response(3, 0, lines[3]);
  expect_error_log(E_RSP_OPCODE, 8, 3, lines[3], "RSP_OPCODE");

  // RSP_IDLE: a COMP_ACK while no transaction is in progress
  caches[9].raw_response(COMP_ACK, 13, lines[3]);
  expect_error_log(E_RSP_IDLE, 9, COMP_ACK, lines[3], "RSP_IDLE");

  // RSP_MISMATCH: wrong address, then the right address from another cache
  caches[10].hold_comp = 1'b1;
  check(caches[10].request(RD_SHARED, lines[4]), "RD_SHARED with its COMP_ACK held");
  wait_until_granted(10, lines[4], 3000);
  index = grant_index(10, lines[4]);
  wrong = lines[4] ^ (40'h1 << 20);
  caches[10].raw_response(COMP_ACK, index, wrong);
  wait_cycles(60);
  caches[11].raw_response(COMP_ACK, index, lines[4]);
  wait_cycles(60);
  caches[10].hold_comp = 1'b0;
  caches[10].release_comp();
  expect_error_log(E_RSP_MISMATCH, 10, COMP_ACK, wrong, "RSP_MISMATCH");

  // RSP_UNEXPECTED: the requester's COMP_ACK before its grant
  serve(12, RD_SHARED, lines[5], "first sharer");
  serve(13, RD_SHARED, lines[5], "second sharer");
  wait_quiet(2000, "two sharers");
  caches[12].hold_acks = 1'b1;
  caches[12].snp_log.delete();
  check(caches[14].request(RD_UNIQUE, lines[5]), "RD_UNIQUE over two sharers");
  wait_until_snooped(12, lines[5], 3000);
  index = snoop_index(12, lines[5]);
  caches[14].raw_response(COMP_ACK, index, lines[5]);
  wait_cycles(60);
  check(caches[14].outstanding.exists(lines[5]), "no grant while a snoop ack is held");
  caches[12].hold_acks = 1'b0;
  caches[12].release_acks();
  expect_error_log(E_RSP_UNEXPECTED, 14, COMP_ACK, lines[5], "RSP_UNEXPECTED");
  expect_response(14, DATA_E, "RD_UNIQUE after the dropped COMP_ACK");

  // RSP_EXTRA_ACK: a second ack from the snooped owner
  serve(15, RD_UNIQUE, lines[6], "owner");
  wait_quiet(2000, "owner");
  caches[16].hold_comp = 1'b1;
  check(caches[16].request(RD_SHARED, lines[6]), "RD_SHARED of an owned line");
  wait_until_granted(16, lines[6], 3000);
  index = snoop_index(15, lines[6]);
  caches[15].raw_response(SNP_ACK, index, lines[6]);
  wait_cycles(60);
  caches[16].hold_comp = 1'b0;
  caches[16].release_comp();
  expect_error_log(E_RSP_EXTRA_ACK, 15, SNP_ACK, lines[6], "RSP_EXTRA_ACK");

  // data where none is expected is logged and still counts
  caches[17].hold_comp = 1'b1;
  check(caches[17].request(RD_UNIQUE, lines[7]), "RD_UNIQUE for a COMP_ACK with data");
  wait_until_granted(17, lines[7], 3000);
  index = grant_index(17, lines[7]);
  caches[17].held_comp.delete();
  caches[17].hold_comp = 1'b0;
  caches[17].raw_response(COMP_ACK, index, lines[7], 1'b1, initial_line(0));
  expect_error_log(E_RSP_UNEXPECTED, 17, COMP_ACK, lines[7], "COMP_ACK with the line flag");
  check(model.line_of(lines[7]).cur < 0, "COMP_ACK with data completes its transaction");

  flush_caches(8000, "errors flush");
  check_memory("errors");
  probe_directory("errors probe");
  check_memory("errors after the probe");
  model.check_idle("errors");
  model.check_empty("errors");
  check_registers_idle();
endtask
