// every register, every pslverr case; read data and pslverr are judged by the model
bit [11:0] register_map[] = '{
    REG_HOME_INFO,
    REG_SLICE,
    REG_STATUS,
    REG_ERR_STATUS,
    REG_ERR_INFO,
    REG_ERR_ADDR_LO,
    REG_ERR_ADDR_HI,
    REG_CNT_CTRL
};

bit [11:0] far_addresses[] = '{12'h100, 12'h200, 12'h400, 12'h800, 12'h840, 12'hc00};

task automatic read_all_registers();  /*verilator no_inline_task*/
  bit [31:0] value;
  foreach (register_map[i]) if (register_map[i] != REG_CNT_CTRL) reg_read(register_map[i], value);
  read_counters();
endtask


task automatic expect_refused(bit write, bit [11:0] addr, bit [31:0] data,
                              string what);  /*verilator no_inline_task*/
  bit [31:0] value;
  bit error;
  if (write) apb.apb_write_response(addr, data, error);
  else apb.apb_read(addr, value, 1'b1);
  if (write) check(error, $sformatf("%s: write 0x%08h to 0x%03h not refused", what, data, addr));
endtask

task automatic test_registers();  /*verilator no_inline_task*/
  bit [31:0] value;
  bit [31:0] counters[NUM_COUNTERS];
  bit [39:0] line = system.line_addr(40'h77 << 3, 5);

  // first cycle of operation, then the reset values
  reg_read(REG_HOME_INFO, value);
  check_value("HOME_INFO", value, SETS | (WAYS << 16) | (ENTRIES << 24));
  read_all_registers();
  wait_cycles(SETS + LOG_DELAY);
  reg_read(REG_STATUS, value);
  check_value("STATUS after the walk", value, 1);

  // SLICE: legal values read back, bits outside MASK and ID refused
  reg_write(REG_SLICE, 32'h57);
  reg_read(REG_SLICE, value);
  check_value("SLICE read back", value, 32'h57);
  foreach (value[bit_index]) begin
    bit [31:0] bad = 32'h1 << bit_index;
    if ((32'h77 & bad) != 0) continue;
    expect_refused(1'b1, REG_SLICE, 32'h57 | bad, "SLICE reserved bit");
  end
  reg_read(REG_SLICE, value);
  check_value("SLICE unchanged by refused writes", value, 32'h57);
  reg_write(REG_SLICE, 32'h0);

  // read-only registers refuse writes and keep their value
  foreach (register_map[i]) begin
    if (register_map[i] == REG_SLICE || register_map[i] == REG_ERR_STATUS ||
        register_map[i] == REG_CNT_CTRL)
      continue;
    expect_refused(1'b1, register_map[i], 32'hffff_ffff, "read-only register");
  end
  for (int k = 0; k < NUM_COUNTERS; k++) begin
    expect_refused(1'b1, REG_CNT + 12'(4 * k), 32'h0, "counter");
  end
  expect_refused(1'b0, REG_CNT_CTRL, 0, "read of CNT_CTRL");

  // unmapped and misaligned addresses
  for (int a = 12'h020; a < 12'h040; a += 4) begin
    expect_refused(1'b0, 12'(a), 0, "unmapped");
    expect_refused(1'b1, 12'(a), 32'h1, "unmapped");
  end
  for (int a = 12'h06c; a < 12'h100; a += 4) expect_refused(1'b0, 12'(a), 0, "unmapped");
  foreach (far_addresses[i]) expect_refused(1'b0, far_addresses[i], 0, "unmapped far");
  expect_refused(1'b0, 12'hffc, 0, "unmapped top");
  expect_refused(1'b1, 12'hffc, 32'h1, "unmapped top");
  for (int a = 1; a < 4; a++) begin
    expect_refused(1'b0, 12'(a), 0, "misaligned");
    expect_refused(1'b0, REG_CNT + 12'(a), 0, "misaligned");
    expect_refused(1'b1, REG_SLICE + 12'(a), 32'h1, "misaligned");
    expect_refused(1'b1, REG_CNT_CTRL + 12'(a), 32'h1, "misaligned");
    expect_refused(1'b1, REG_ERR_STATUS + 12'(a), 32'hff, "misaligned");
  end

  // counters: traffic, refused clears, then a clear
  serve(2, RD_UNIQUE, line, "traffic for the counters");
  serve(3, RD_SHARED, line, "traffic for the counters");
  wait_quiet(2000, "traffic for the counters");
  wait_cycles(LOG_DELAY + 4);
  read_counters();
  for (int k = 0; k < NUM_COUNTERS; k++) reg_read(REG_CNT + 12'(4 * k), counters[k]);
  check(counters[0] == 1 && counters[1] == 1 && counters[CNT_SNOOPS] == 1,
        "counters moved by the traffic");
  expect_refused(1'b1, REG_CNT_CTRL, 32'h0, "CNT_CTRL 0");
  expect_refused(1'b1, REG_CNT_CTRL, 32'h2, "CNT_CTRL 2");
  expect_refused(1'b1, REG_CNT_CTRL, 32'hffff_ffff, "CNT_CTRL all ones");
  for (int k = 0; k < NUM_COUNTERS; k++) begin
    reg_read(REG_CNT + 12'(4 * k), value);
    check_value($sformatf("CNT[%0d] after refused clears", k), value, counters[k]);
  end
  reg_write(REG_CNT_CTRL, 32'h1);
  for (int k = 0; k < NUM_COUNTERS; k++) begin
    reg_read(REG_CNT + 12'(4 * k), value);
    check_value($sformatf("CNT[%0d] after the clear", k), value, 0);
  end

  // ERR_STATUS: bits above 7 ignored, write 1 to clear
  caches[4].raw_request(6, line, HOME);
  wait_quiet(2000, "reserved opcode");
  wait_cycles(LOG_DELAY + 4);
  reg_read(REG_ERR_STATUS, value);
  check_value("ERR_STATUS after a reserved opcode", value, 1);
  reg_write(REG_ERR_STATUS, 32'hffff_ff00);
  reg_read(REG_ERR_STATUS, value);
  check_value("ERR_STATUS after writing ones above bit 7", value, 1);
  reg_write(REG_ERR_STATUS, 32'h0);
  reg_read(REG_ERR_STATUS, value);
  check_value("ERR_STATUS after writing 0", value, 1);
  reg_read(REG_ERR_INFO, value);
  check_value("ERR_INFO of the reserved opcode", value, (4 << 8) | (6 << 16));
  reg_write(REG_ERR_STATUS, 32'h1);
  read_all_registers();
  reg_read(REG_ERR_STATUS, value);
  check_value("ERR_STATUS after the clear", value, 0);

  flush_caches(4000, "registers flush");
  model.check_idle("registers");
  check_registers_idle();
endtask
