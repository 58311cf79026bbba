// home registers, pslverr as the home's model predicts it; read data is checked by the model
task automatic reg_read(input int h, input bit [11:0] addr, output bit [31:0] data);
  home_bus.get();
  home_select = h;
  home_apb.apb_read(addr, data, models[h].expect_pslverr(1'b0, addr, '0));
  home_bus.put();
endtask

task automatic reg_write(input int h, input bit [11:0] addr, input bit [31:0] data);
  home_bus.get();
  home_select = h;
  home_apb.apb_write(addr, data, models[h].expect_pslverr(1'b1, addr, data));
  home_bus.put();
endtask

task automatic program_slices();
  bit [31:0] value;
  foreach (HOME_NODES[h]) begin
    reg_write(h, REG_SLICE, (h << 4) | SLICE_MASK);
    reg_read(h, REG_SLICE, value);
  end
endtask

task automatic read_counters(int h);
  bit [31:0] value;
  for (int k = 0; k < NUM_COUNTERS; k++) reg_read(h, REG_CNT + 12'(4 * k), value);
endtask

task automatic read_error_log(int h);
  bit [31:0] value;
  reg_read(h, REG_ERR_STATUS, value);
  reg_read(h, REG_ERR_INFO, value);
  reg_read(h, REG_ERR_ADDR_LO, value);
  reg_read(h, REG_ERR_ADDR_HI, value);
endtask

// counters, error log and status of every home, each read checked by its model
task automatic check_registers_idle();
  bit [31:0] value;
  wait_cycles(LOG_DELAY + 4);
  foreach (HOME_NODES[h]) begin
    read_counters(h);
    read_error_log(h);
    reg_read(h, REG_STATUS, value);
  end
endtask

task automatic expect_no_errors(string what);
  foreach (HOME_NODES[h]) begin
    check_value($sformatf("%s: errors the model of home %0d predicts", what, HOME_NODES[h]),
                models[h].err_status, 0);
  end
endtask

function automatic int slot_of(int home);
  foreach (HOME_NODES[h]) if (HOME_NODES[h] == home) return h;
  return -1;
endfunction

// a line of the given home, in the given set
function automatic bit [39:0] home_line(int h, int set);
  bit [39:0] high = (40'($urandom_range(32'hffff, 1)) << 3) | 40'(h);
  return system.line_addr(high, set);
endfunction

// lines of every home drawn in a few sets, so that requests collide
function automatic void make_pool(int per_home, int sets_used, ref bit [39:0] lines[$]);
  int set_base = $urandom_range(SETS - 1);
  bit [39:0] addr;
  int set;
  lines.delete();
  foreach (HOME_NODES[h]) begin
    for (int i = 0; i < per_home; i++) begin
      set = (set_base + (i % sets_used) * 37) % SETS;
      do addr = home_line(h, set); while (addr inside {lines});
      lines.push_back(addr);
    end
  end
endfunction

function automatic bit bench_idle();
  foreach (caches[n]) if (caches[n] != null && !caches[n].idle()) return 1'b0;
  foreach (models[h]) if (models[h].busy()) return 1'b0;
  return in_flight == 0 && memory_idle == '1;
endfunction

function automatic void report_stuck();
  int shown = 0;
  foreach (caches[n]) begin
    if (caches[n] == null || caches[n].idle() || shown >= 6) continue;
    shown++;
    $display("  cache %0d: %0d outstanding, %0d REQ and %0d RSP queued", n,
             caches[n].outstanding.size(), caches[n].req_queue.size(), caches[n].rsp_queue.size());
    foreach (caches[n].outstanding[addr]) begin
      $display("    %s 0x%010h at home %0d since cycle %0d", req_name(caches[n].outstanding[addr].op
               ), addr, caches[n].outstanding[addr].home, caches[n].outstanding[addr].stamp);
    end
  end
  $display("  %0d messages in the network, memories idle %b", in_flight, memory_idle);
  foreach (models[h]) begin
    for (int i = 0; i < ENTRIES; i++) begin
      if (models[h].txns[i] != null) begin
        $display("  home %0d open: %s, snoop %0b acks %0d/%0d, response %0b", HOME_NODES[h],
                 models[h].txns[i].name(), models[h].txns[i].snp_sent, models[h].txns[i].acks,
                 models[h].txns[i].acks_expected, models[h].txns[i].rsp_sent);
      end
    end
  end
endfunction

task automatic wait_quiet(int budget, string what);
  int waited = 0;
  int calm = 0;
  while (calm < CALM_CYCLES && waited < budget) begin
    @(posedge clk);
    waited++;
    if (bench_idle()) calm++;
    else calm = 0;
  end
  if (calm < CALM_CYCLES) begin
    fail($sformatf("%s: traffic not finished after %0d cycles", what, budget));
    report_stuck();
  end else begin
    pass();
  end
endtask

// a request under the cache rules, answered before the task returns
task automatic serve(int node, int op, bit [39:0] addr, string what, int budget = 4000);
  int waited = 0;
  if (!caches[node].request(op, addr)) begin
    fail($sformatf("%s: cache %0d may not send %s for 0x%010h", what, node, req_name(op), addr));
    return;
  end
  while (caches[node].outstanding.exists(
      addr
  ) && waited < budget) begin
    @(posedge clk);
    waited++;
  end
  check(!caches[node].outstanding.exists(addr), $sformatf(
        "%s: %s of cache %0d for 0x%010h unanswered", what, req_name(op), node, addr));
endtask

// every cache gives up what it holds
task automatic flush_caches(int budget, string what);
  int waited = 0;
  bit holding = 1'b1;
  foreach (caches[n]) if (caches[n] != null) caches[n].flushing = 1'b1;
  while (holding && waited < budget) begin
    @(posedge clk);
    waited++;
    holding = 1'b0;
    foreach (caches[n]) if (caches[n] != null && caches[n].holds_any()) holding = 1'b1;
  end
  foreach (caches[n]) if (caches[n] != null) caches[n].flushing = 1'b0;
  check(!holding, $sformatf("%s: caches still hold lines after %0d cycles", what, budget));
  wait_quiet(budget, what);
endtask

// After a flush every directory must be empty: one RD_UNIQUE per line, and a model rejects any
// snoop other than a back-invalidation.
task automatic probe_directory(string what);
  bit [39:0] lines[$];
  int node = 0;
  foreach (truth.value[addr]) lines.push_back(addr);
  foreach (lines[i]) begin
    do node = (node + 1) % NODES; while (caches[node] == null);
    if (!caches[node].request(RD_UNIQUE, lines[i])) begin
      wait_quiet(20000, what);
      check(caches[node].request(RD_UNIQUE, lines[i]), {what, ": probe request"});
    end
  end
  wait_quiet(20000, what);
  flush_caches(20000, {what, " after the probe"});
endtask

// every memory against the last written value of each of its lines
function automatic void check_memory(string what);
  int wrong = 0;
  bn_home_memory memory;
  foreach (truth.value[addr]) begin
    memory = memories[system.home_of(addr)];
    if (memory.read(addr) != truth.value[addr]) begin
      wrong++;
      if (wrong <= 5) begin
        fail($sformatf(
             "%s: memory of home %0d holds %s at 0x%010h, last written %s",
             what,
             system.home_of(
                 addr
             ),
             short_line(
                 memory.read(addr)
             ),
             addr,
             short_line(
                 truth.value[addr]
             )
             ));
      end
    end
  end
  if (wrong == 0) pass();
endfunction

// end of every test: nothing lost, memories right, directories empty, registers as predicted
task automatic final_checks(string what);
  wait_quiet(30000, {what, " drain"});
  check_network_empty(what);
  flush_caches(30000, {what, " flush"});
  check_memory(what);
  probe_directory({what, " probe"});
  check_memory({what, " after the probe"});
  check_network_empty({what, " after the probe"});
  foreach (models[h]) begin
    models[h].check_idle(what);
    models[h].check_empty(what);
  end
  check_registers_idle();
  expect_no_errors(what);
  check_noc_errors(what);
endtask

// random traffic from every cache over a pool of lines
function automatic void random_environment();
  int percent = 70;
  void'($value$plusargs("READY=%d", percent));
  foreach (HOME_NODES[h]) begin
    memories[HOME_NODES[h]].ready_percent = percent;
    memories[HOME_NODES[h]].latency_min   = 1;
    memories[HOME_NODES[h]].latency_max   = 40;
  end
endfunction

function automatic void start_traffic(ref bit [39:0] pool[$], input bit loaded);
  int think_max = 12;
  void'($value$plusargs("THINK_MAX=%d", think_max));
  foreach (caches[n]) begin
    if (caches[n] == null) continue;
    caches[n].pool = pool;
    caches[n].keep_loaded = loaded;
    caches[n].think_min = 0;
    caches[n].think_max = loaded ? 0 : $urandom_range(think_max, 1);
    caches[n].snp_ready_percent = $urandom_range(100, 40);
    caches[n].rsp_ready_percent = $urandom_range(100, 40);
    caches[n].random_on = 1'b1;
  end
endfunction

function automatic void stop_traffic();
  foreach (caches[n]) if (caches[n] != null) caches[n].random_on = 1'b0;
endfunction

function automatic void ready_caches();
  foreach (caches[n]) begin
    if (caches[n] == null) continue;
    caches[n].snp_ready_percent = 100;
    caches[n].rsp_ready_percent = 100;
  end
endfunction

// status and counters read under traffic; each model checks what is settled
task automatic poll_registers(int cycles);
  bit [31:0] value;
  int waited = 0;
  int h;
  while (waited < cycles) begin
    wait_cycles(200);
    waited += 200;
    h = $urandom_range(HOMES - 1);
    reg_read(h, REG_STATUS, value);
    reg_read(h, REG_CNT + 4 * $urandom_range(NUM_COUNTERS - 1), value);
  end
endtask

function automatic int open_transactions();
  int total = 0;
  foreach (models[h]) for (int i = 0; i < ENTRIES; i++) total += models[h].txns[i] != null;
  return total;
endfunction

function automatic int snoop_copies_in_flight();
  int total = 0;
  foreach (snp_flight[key]) total += snp_flight[key];
  return total;
endfunction

function automatic longint total_grants();
  longint total = 0;
  foreach (caches[n]) if (caches[n] != null) total += caches[n].grants;
  return total;
endfunction

// mesh configuration, changed through the mesh's own registers
localparam int STATUS_DONE = 4;
localparam int STATUS_EPOCH = 8;
localparam int GO_BUDGET = 20000;

bn_ref_pkg::cfg_t shadow_cfg;
bn_ref_pkg::cfg_t active_cfg;
bit epoch_bit = 1'b0;
int epoch_count = 0;
longint go_cycle;
longint go_sends;

function automatic void epoch_reset();
  shadow_cfg  = bn_ref_pkg::reset_cfg(MESH_X, MESH_Y, MESH_Z);
  active_cfg  = shadow_cfg;
  epoch_bit   = 1'b0;
  epoch_count = 0;
endfunction

function automatic bn_ref_pkg::cfg_t make_cfg(int mode, int part);
  bn_ref_pkg::cfg_t c = bn_ref_pkg::reset_cfg(MESH_X, MESH_Y, MESH_Z);
  c.mode = mode;
  c.part = part;
  return c;
endfunction

function automatic string cfg_name(bn_ref_pkg::cfg_t c);
  string modes[3] = '{"TREE", "COLUMN_PARTITION", "SERIAL"};
  string parts[3] = '{"ONE", "HALF", "QUAD"};
  string text = $sformatf("%s/%s", modes[c.mode], parts[c.part]);
  for (int col = 0; col < MESH_X * MESH_Y; col++) begin
    if (c.elev[col] != col) text = {text, $sformatf(" ELEV[%0d]=%0d", col, c.elev[col])};
  end
  return text;
endfunction

function automatic longint sends_total();
  return sent[CLS_REQ] + sent[CLS_SNP] + sent[CLS_RSP];
endfunction

task automatic write_shadow(bn_ref_pkg::cfg_t next);
  if (!bn_ref_pkg::cfg_valid(next))
    fail({"configuration refused by the mesh model: ", cfg_name(next)});
  if (next.mode != shadow_cfg.mode) noc_apb.apb_write(bn_ref_pkg::REG_MC_MODE_SHADOW, next.mode);
  if (next.part != shadow_cfg.part) noc_apb.apb_write(bn_ref_pkg::REG_PART_SHADOW, next.part);
  for (int col = 0; col < MESH_X * MESH_Y; col++) begin
    if (next.elev[col] != shadow_cfg.elev[col]) begin
      noc_apb.apb_write(bn_ref_pkg::elev_shadow_addr(col), next.elev[col]);
    end
  end
  shadow_cfg = next;
endtask

// Sends taken up to the fourth edge after the GO belong to the old configuration, later ones
// must wait for DONE.
task automatic start_go();
  noc_apb.apb_write(bn_ref_pkg::REG_EPOCH_CMD, 1);
  go_cycle = cycle_count;
  while (cycle_count < go_cycle + 4) @(negedge clk);
  go_sends = sends_total();
endtask

task automatic wait_done(int budget, string what);
  bit [31:0] status;
  bit [31:0] expected;
  longint taken;
  do begin
    taken = sends_total();
    noc_apb.apb_read(bn_ref_pkg::REG_EPOCH_STATUS, status);
    if (!status[STATUS_DONE] && taken != go_sends) begin
      fail($sformatf("%s: %0d sends accepted during the change", what, taken - go_sends));
      go_sends = taken;
    end
  end while (!status[STATUS_DONE] && cycle_count - go_cycle < budget);
  if (!status[STATUS_DONE]) begin
    fail($sformatf(
         "%s: DONE not set after %0d cycles, EPOCH_STATUS 0x%08h",
         what,
         cycle_count - go_cycle,
         status
         ));
    return;
  end
  epoch_bit = ~epoch_bit;
  epoch_count++;
  active_cfg = shadow_cfg;
  expected = '0;
  expected[STATUS_DONE] = 1'b1;
  expected[STATUS_EPOCH] = epoch_bit;
  expected[31:16] = 16'(epoch_count);
  check_value({what, ": EPOCH_STATUS after DONE"}, status, expected);
  $display("%s: done %0d cycles after the GO", what, cycle_count - go_cycle);
endtask

task automatic check_active(string what);
  noc_apb.apb_check(bn_ref_pkg::REG_MC_MODE_ACTIVE, active_cfg.mode, {"MC_MODE_ACTIVE ", what});
  noc_apb.apb_check(bn_ref_pkg::REG_PART_ACTIVE, active_cfg.part, {"PART_ACTIVE ", what});
  for (int col = 0; col < MESH_X * MESH_Y; col++) begin
    noc_apb.apb_check(bn_ref_pkg::elev_active_addr(col), active_cfg.elev[col], $sformatf(
                      "ELEV_ACTIVE[%0d] %s", col, what));
  end
endtask

task automatic change_config(bn_ref_pkg::cfg_t next, string what);
  write_shadow(next);
  start_go();
  wait_done(GO_BUDGET, what);
  check_active(what);
endtask

// the mesh logs no malformed send
task automatic check_noc_errors(string what);
  noc_apb.apb_check(bn_ref_pkg::REG_ERR_STATUS, 0, {"mesh ERR_STATUS ", what});
endtask

// a line of an unused address, so that no cache holds it yet
function automatic bit [39:0] fresh_line(int h);
  bit [39:0] addr;
  do addr = home_line(h, $urandom_range(SETS - 1)); while (truth.value.exists(addr));
  return addr;
endfunction

// the first holder owns and writes the line, the others then share it
task automatic share_line(bit [39:0] addr, ref int holders[$], input string what);
  serve(holders[0], RD_UNIQUE, addr, what);
  check(caches[holders[0]].store(addr), {what, ": store by the first holder"});
  for (int i = 1; i < holders.size(); i++) begin
    check(caches[holders[i]].request(RD_SHARED, addr), $sformatf(
          "%s: RD_SHARED from %0d", what, holders[i]));
  end
  wait_quiet(20000, what);
  foreach (holders[i]) begin
    check(caches[holders[i]].state_of(addr) == ST_S, $sformatf(
          "%s: cache %0d holds the line in S", what, holders[i]));
  end
endtask

// A cache outside the holders asks to write the line: one SNP send from the home with exactly the
// holders in its mask, one copy at each of them, and DATA_E with the written value.
task automatic invalidate_sharers(int h, ref int holders[$], input int writer, input string what);
  bit [63:0] mask = '0;
  bit [39:0] addr = fresh_line(h);
  bit [511:0] written;
  hmsg_t grant;
  int sends = 0;
  int index = -1;
  int copies;
  bit [31:0] value;

  foreach (holders[i]) mask[holders[i]] = 1'b1;
  share_line(addr, holders, what);
  written = truth.last_value(addr);
  foreach (caches[n]) if (caches[n] != null) caches[n].snp_log.delete();
  home_snoops.delete();
  reg_write(h, REG_CNT_CTRL, 1);

  serve(writer, RD_UNIQUE, addr, what);
  wait_quiet(4000, what);

  // one SNP send at the home, to exactly the holders
  foreach (home_snoops[i]) begin
    if (home_snoops[i].addr != addr) continue;
    sends++;
    index = home_snoops[i].tag[4:0];
    check_value({what, ": snoop from node"}, home_snoops[i].src, HOME_NODES[h]);
    check_value({what, ": snoop opcode"}, home_snoops[i].tag[7:5], SNP_INV);
    check(home_snoops[i].mask == mask, $sformatf(
          "%s: snoop mask %016h, expected %016h", what, home_snoops[i].mask, mask));
  end
  check_value({what, ": SNP sends for the line"}, sends, 1);

  // one copy at each holder and none anywhere else
  foreach (caches[n]) begin
    if (caches[n] == null) continue;
    copies = 0;
    foreach (caches[n].snp_log[i]) begin
      if (caches[n].snp_log[i].addr != addr) continue;
      copies++;
      check(caches[n].snp_log[i].src == HOME_NODES[h] && caches[n].snp_log[i].tag == make_tag(
            SNP_INV, index), $sformatf(
            "%s: cache %0d got tag %02h from %0d",
            what,
            n,
            caches[n].snp_log[i].tag,
            caches[n].snp_log[i].src
            ));
    end
    check_value($sformatf("%s: snoop copies at cache %0d", what, n), copies, mask[n]);
    if (mask[n]) begin
      check(caches[n].state_of(addr) == ST_I, $sformatf("%s: cache %0d invalidated", what, n));
    end
  end

  // the writer owns the line with the value the first holder wrote
  check(caches[writer].rsp_log.size() != 0, {what, ": writer got a response"});
  if (caches[writer].rsp_log.size() != 0) begin
    grant = caches[writer].rsp_log[caches[writer].rsp_log.size()-1];
    check_value({what, ": writer's response"}, grant.tag[7:5], DATA_E);
    check(grant.addr == addr && grant.line && grant.data == written, $sformatf(
          "%s: DATA_E carries %s, written %s", what, short_line(grant.data), short_line(written)));
  end
  check(caches[writer].state_of(addr) == ST_E, {what, ": writer holds the line in E"});

  // the home counted one snoop and its targets
  wait_cycles(LOG_DELAY + 4);
  reg_read(h, REG_CNT + 4 * CNT_SNOOPS, value);
  check_value({what, ": SNOOPS"}, value, 1);
  reg_read(h, REG_CNT + 4 * CNT_TARGETS, value);
  check_value({what, ": SNOOP_TARGETS"}, value, holders.size());
endtask
