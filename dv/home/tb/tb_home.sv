`timescale 1ns / 1ps

module tb_home #(
    parameter int SETS = 256,
    parameter int WAYS = 8,
    parameter int MAX_OUT = 2,
    parameter int HOME = 45
);
  import bn_home_ref_pkg::*;
  import bn_home_tb_pkg::*;

  localparam int NODES = 64;
  localparam int HOME_NODES[1] = '{HOME};
  localparam realtime CLOCK_HIGH = 1.388ns;
  localparam realtime CLOCK_LOW = 1.389ns;
  localparam int RESET_CYCLES = 6;
  localparam int SETTLE_CYCLES = 40;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;

  // network lanes, node n in lane n
  wire [NODES-1:0] req_tx_valid;
  wire [NODES-1:0] req_tx_ready;
  wire [NODES*6-1:0] req_tx_dst;
  wire [NODES*8-1:0] req_tx_tag;
  wire [NODES*40-1:0] req_tx_addr;
  wire [NODES-1:0] req_rx_valid;
  wire [NODES-1:0] req_rx_ready;
  wire [NODES*6-1:0] req_rx_src;
  wire [NODES*8-1:0] req_rx_tag;
  wire [NODES*40-1:0] req_rx_addr;
  wire [NODES-1:0] snp_tx_valid;
  wire [NODES-1:0] snp_tx_ready;
  wire [NODES*64-1:0] snp_tx_mask;
  wire [NODES*8-1:0] snp_tx_tag;
  wire [NODES*40-1:0] snp_tx_addr;
  wire [NODES-1:0] snp_rx_valid;
  wire [NODES-1:0] snp_rx_ready;
  wire [NODES*6-1:0] snp_rx_src;
  wire [NODES*8-1:0] snp_rx_tag;
  wire [NODES*40-1:0] snp_rx_addr;
  wire [NODES-1:0] rsp_tx_valid;
  wire [NODES-1:0] rsp_tx_ready;
  wire [NODES*6-1:0] rsp_tx_dst;
  wire [NODES*8-1:0] rsp_tx_tag;
  wire [NODES*40-1:0] rsp_tx_addr;
  wire [NODES-1:0] rsp_tx_line;
  wire [NODES*512-1:0] rsp_tx_data;
  wire [NODES-1:0] rsp_rx_valid;
  wire [NODES-1:0] rsp_rx_ready;
  wire [NODES*6-1:0] rsp_rx_src;
  wire [NODES*8-1:0] rsp_rx_tag;
  wire [NODES*40-1:0] rsp_rx_addr;
  wire [NODES-1:0] rsp_rx_line;
  wire [NODES*512-1:0] rsp_rx_data;

  longint cycle_count = 0;
  longint cycle_budget = 200000;
  longint release_edge;
  longint rules_broken;
  int release_edges = 0;
  logic running;
  event started;

  string test_name = "smoke";
  int seed = 1;
  bn_home_ref model;

  bn_home_agents #(
      .SETS(SETS),
      .WAYS(WAYS),
      .MAX_OUT(MAX_OUT),
      .NODES(NODES),
      .HOME_NODES(HOME_NODES)
  ) agents (
      .models('{model}),
      .clk(clk),
      .rst_n(rst_n),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .req_tx_valid(req_tx_valid),
      .req_tx_ready(req_tx_ready),
      .req_tx_dst(req_tx_dst),
      .req_tx_tag(req_tx_tag),
      .req_tx_addr(req_tx_addr),
      .req_rx_valid(req_rx_valid),
      .req_rx_ready(req_rx_ready),
      .req_rx_src(req_rx_src),
      .req_rx_tag(req_rx_tag),
      .req_rx_addr(req_rx_addr),
      .snp_tx_valid(snp_tx_valid),
      .snp_tx_ready(snp_tx_ready),
      .snp_tx_mask(snp_tx_mask),
      .snp_tx_tag(snp_tx_tag),
      .snp_tx_addr(snp_tx_addr),
      .snp_rx_valid(snp_rx_valid),
      .snp_rx_ready(snp_rx_ready),
      .snp_rx_src(snp_rx_src),
      .snp_rx_tag(snp_rx_tag),
      .snp_rx_addr(snp_rx_addr),
      .rsp_tx_valid(rsp_tx_valid),
      .rsp_tx_ready(rsp_tx_ready),
      .rsp_tx_dst(rsp_tx_dst),
      .rsp_tx_tag(rsp_tx_tag),
      .rsp_tx_addr(rsp_tx_addr),
      .rsp_tx_line(rsp_tx_line),
      .rsp_tx_data(rsp_tx_data),
      .rsp_rx_valid(rsp_rx_valid),
      .rsp_rx_ready(rsp_rx_ready),
      .rsp_rx_src(rsp_rx_src),
      .rsp_rx_tag(rsp_rx_tag),
      .rsp_rx_addr(rsp_rx_addr),
      .rsp_rx_line(rsp_rx_line),
      .rsp_rx_data(rsp_rx_data),
      .release_edge(release_edge),
      .rules_broken(rules_broken)
  );

  bn_home_net #(
      .NODES(NODES),
      .STREAM_NODE(HOME)
  ) net (
      .clk(clk),
      .rst_n(rst_n),
      .req_tx_valid(req_tx_valid),
      .req_tx_ready(req_tx_ready),
      .req_tx_dst(req_tx_dst),
      .req_tx_tag(req_tx_tag),
      .req_tx_addr(req_tx_addr),
      .req_rx_valid(req_rx_valid),
      .req_rx_ready(req_rx_ready),
      .req_rx_src(req_rx_src),
      .req_rx_tag(req_rx_tag),
      .req_rx_addr(req_rx_addr),
      .snp_tx_valid(snp_tx_valid),
      .snp_tx_ready(snp_tx_ready),
      .snp_tx_mask(snp_tx_mask),
      .snp_tx_tag(snp_tx_tag),
      .snp_tx_addr(snp_tx_addr),
      .snp_rx_valid(snp_rx_valid),
      .snp_rx_ready(snp_rx_ready),
      .snp_rx_src(snp_rx_src),
      .snp_rx_tag(snp_rx_tag),
      .snp_rx_addr(snp_rx_addr),
      .rsp_tx_valid(rsp_tx_valid),
      .rsp_tx_ready(rsp_tx_ready),
      .rsp_tx_dst(rsp_tx_dst),
      .rsp_tx_tag(rsp_tx_tag),
      .rsp_tx_addr(rsp_tx_addr),
      .rsp_tx_line(rsp_tx_line),
      .rsp_tx_data(rsp_tx_data),
      .rsp_rx_valid(rsp_rx_valid),
      .rsp_rx_ready(rsp_rx_ready),
      .rsp_rx_src(rsp_rx_src),
      .rsp_rx_tag(rsp_rx_tag),
      .rsp_rx_addr(rsp_rx_addr),
      .rsp_rx_line(rsp_rx_line),
      .rsp_rx_data(rsp_rx_data)
  );

  bn_apb_bfm apb (
      .clk(clk),
      .rst_n(rst_n),
      .running(running),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr)
  );

  // home and memory ports as the directed tests sample them
  wire home_req_rx_valid = req_rx_valid[HOME];
  wire home_req_rx_ready = req_rx_ready[HOME];
  wire [5:0] home_req_rx_src = req_rx_src[HOME*6+:6];
  wire [7:0] home_req_rx_tag = req_rx_tag[HOME*8+:8];
  wire [39:0] home_req_rx_addr = req_rx_addr[HOME*40+:40];
  wire home_snp_tx_valid = snp_tx_valid[HOME];
  wire home_snp_tx_ready = snp_tx_ready[HOME];
  wire [63:0] home_snp_tx_mask = snp_tx_mask[HOME*64+:64];
  wire [7:0] home_snp_tx_tag = snp_tx_tag[HOME*8+:8];
  wire [39:0] home_snp_tx_addr = snp_tx_addr[HOME*40+:40];
  wire home_rsp_tx_valid = rsp_tx_valid[HOME];
  wire home_rsp_tx_ready = rsp_tx_ready[HOME];
  wire [5:0] home_rsp_tx_dst = rsp_tx_dst[HOME*6+:6];
  wire [7:0] home_rsp_tx_tag = rsp_tx_tag[HOME*8+:8];
  wire [39:0] home_rsp_tx_addr = rsp_tx_addr[HOME*40+:40];
  wire home_rsp_tx_line = rsp_tx_line[HOME];
  wire [511:0] home_rsp_tx_data = rsp_tx_data[HOME*512+:512];
  wire home_rsp_rx_valid = rsp_rx_valid[HOME];
  wire home_rsp_rx_ready = rsp_rx_ready[HOME];
  wire [5:0] home_rsp_rx_src = rsp_rx_src[HOME*6+:6];
  wire [7:0] home_rsp_rx_tag = rsp_rx_tag[HOME*8+:8];
  wire [39:0] home_rsp_rx_addr = rsp_rx_addr[HOME*40+:40];
  wire home_rsp_rx_line = rsp_rx_line[HOME];
  wire [511:0] home_rsp_rx_data = rsp_rx_data[HOME*512+:512];
  wire mem_rd_req_valid = agents.home[0].mem_rd_req_valid;
  wire mem_rd_req_ready = agents.home[0].mem_rd_req_ready;
  wire [39:0] mem_rd_req_addr = agents.home[0].mem_rd_req_addr;
  wire [4:0] mem_rd_req_id = agents.home[0].mem_rd_req_id;
  wire mem_rd_rsp_valid = agents.home[0].mem_rd_rsp_valid;
  wire mem_rd_rsp_ready = agents.home[0].mem_rd_rsp_ready;
  wire [4:0] mem_rd_rsp_id = agents.home[0].mem_rd_rsp_id;
  wire [511:0] mem_rd_rsp_data = agents.home[0].mem_rd_rsp_data;
  wire mem_wr_req_valid = agents.home[0].mem_wr_req_valid;
  wire mem_wr_req_ready = agents.home[0].mem_wr_req_ready;
  wire [39:0] mem_wr_req_addr = agents.home[0].mem_wr_req_addr;
  wire [4:0] mem_wr_req_id = agents.home[0].mem_wr_req_id;
  wire [511:0] mem_wr_req_data = agents.home[0].mem_wr_req_data;
  wire mem_wr_rsp_valid = agents.home[0].mem_wr_rsp_valid;
  wire mem_wr_rsp_ready = agents.home[0].mem_wr_rsp_ready;
  wire [4:0] mem_wr_rsp_id = agents.home[0].mem_wr_rsp_id;

  always @(posedge clk) begin
    cycle_count++;
    now = cycle_count;
    bn_home_tb_pkg::cycle = cycle_count;
    bn_tb_pkg::reset_checks <= 1'b1;
    if (cycle_count == cycle_budget) watchdog();
  end

  `include "home_bench.svh"

  function automatic bit bench_idle();
    foreach (caches[n]) if (caches[n] != null && !caches[n].idle()) return 1'b0;
    return net.idle() && agents.home[0].mem.idle() && !model.busy();
  endfunction

  task automatic wait_quiet(int budget, string what);  /*verilator no_inline_task*/
    int waited = 0;
    int calm = 0;
    while (calm < 12 && waited < budget) begin
      @(posedge clk);
      waited++;
      if (bench_idle()) calm++;
      else calm = 0;
    end
    if (calm < 12) begin
      fail($sformatf("%s: traffic not finished after %0d cycles", what, budget));
      report_stuck();
    end else begin
      pass();
    end
  endtask

  function automatic void report_stuck();
    int shown = 0;
    foreach (caches[n]) begin
      if (caches[n] == null || caches[n].idle() || shown >= 6) continue;
      shown++;
      $display("  cache %0d: %0d outstanding, %0d REQ and %0d RSP queued, held %0d/%0d/%0d", n,
               caches[n].outstanding.size(), caches[n].req_queue.size(), caches[n].rsp_queue.size(),
               caches[n].held_acks.size(), caches[n].held_comp.size(), caches[n].held_wb.size());
      foreach (caches[n].outstanding[addr]) begin
        $display("    %s 0x%010h since cycle %0d", req_name(caches[n].outstanding[addr].op), addr,
                 caches[n].outstanding[addr].stamp);
      end
    end
    $display("  net idle %0b, memory idle %0b, model busy %0b", net.idle(),
             agents.home[0].mem.idle(), model.busy());
    for (int i = 0; i < ENTRIES; i++) begin
      if (model.txns[i] != null) begin
        $display("  open: %s, snoop %0b acks %0d/%0d, response %0b", model.txns[i].name(),
                 model.txns[i].snp_sent, model.txns[i].acks, model.txns[i].acks_expected,
                 model.txns[i].rsp_sent);
      end
    end
  endfunction

  // registers, pslverr expected as the model predicts it; read data is checked by the model
  task automatic reg_read(input bit [11:0] addr,
                          output bit [31:0] data);  /*verilator no_inline_task*/
    apb.apb_read(addr, data, model.expect_pslverr(1'b0, addr, '0));
  endtask

  task automatic reg_write(input bit [11:0] addr,
                           input bit [31:0] data);  /*verilator no_inline_task*/
    apb.apb_write(addr, data, model.expect_pslverr(1'b1, addr, data));
  endtask

  task automatic read_counters();  /*verilator no_inline_task*/
    bit [31:0] value;
    for (int k = 0; k < NUM_COUNTERS; k++) reg_read(REG_CNT + 12'(4 * k), value);
  endtask

  task automatic read_error_log();  /*verilator no_inline_task*/
    bit [31:0] value;
    reg_read(REG_ERR_STATUS, value);
    reg_read(REG_ERR_INFO, value);
    reg_read(REG_ERR_ADDR_LO, value);
    reg_read(REG_ERR_ADDR_HI, value);
  endtask

  task automatic clear_errors();  /*verilator no_inline_task*/
    reg_write(REG_ERR_STATUS, 32'hff);
  endtask

  // a request under the cache rules, answered before the task returns
  task automatic serve(int node, int op, bit [39:0] addr, string what,
                       int budget = 4000);  /*verilator no_inline_task*/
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

  function automatic int last_response(int node);
    int size = caches[node].rsp_log.size();
    return size == 0 ? -1 : int'(caches[node].rsp_log[size-1].tag[7:5]);
  endfunction

  task automatic expect_response(int node, int op, string what);  /*verilator no_inline_task*/
    int seen = last_response(node);
    if (seen != op) begin
      fail($sformatf(
           "%s: cache %0d got %s, expected %s",
           what,
           node,
           seen < 0 ? "nothing" : rsp_name(
               seen
           ),
           rsp_name(
               op
           )
           ));
    end else begin
      pass();
    end
  endtask

  // every cache gives up what it holds
  task automatic flush_caches(int budget, string what);  /*verilator no_inline_task*/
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

  // After a flush the directory must hold nothing: one RD_UNIQUE per line, and the model
  // rejects any snoop other than a back-invalidation. Stale holders are otherwise only seen by
  // a later snoop.
  task automatic probe_directory(string what);  /*verilator no_inline_task*/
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

  // memory against the last written value of every line
  function automatic void check_memory(string what);
    bn_home_memory memory = memories[HOME];
    int wrong = 0;
    foreach (truth.value[addr]) begin
      if (memory.read(addr) != truth.value[addr]) begin
        wrong++;
        if (wrong <= 5) begin
          fail($sformatf(
               "%s: memory holds %s at 0x%010h, last written %s",
               what,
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

  // counters, error log and status, each read checked by the model
  task automatic check_registers_idle();  /*verilator no_inline_task*/
    bit [31:0] value;
    wait_cycles(LOG_DELAY + 4);
    read_counters();
    read_error_log();
    reg_read(REG_STATUS, value);
  endtask

  task automatic expect_no_errors(string what);  /*verilator no_inline_task*/
    check_value({what, ": errors the model predicts"}, model.err_status, 0);
  endtask

  // lines drawn in a few sets, so that requests collide and ways run out
  function automatic void make_pool(int count, int sets_used, ref bit [39:0] lines[$]);
    int set_base = $urandom_range(SETS - 1);
    lines.delete();
    for (int i = 0; i < count; i++) begin
      int set = (set_base + (i % sets_used) * 37) % SETS;
      lines.push_back(system.line_addr(40'($urandom_range(32'hffff, 1)) << 3, set));
    end
  endfunction

  // reset of the home, its caches, the network and the memory, asserted and released between edges
  task automatic reset_all(int cycles);  /*verilator no_inline_task*/
    @(posedge clk);
    #(CLOCK_HIGH / 3);
    rst_n = 1'b0;
    #(0.1ns);
    foreach (caches[n]) if (caches[n] != null) caches[n].reset();
    foreach (truth.value[addr]) truth.reload(addr, memories[HOME].read(addr));
    model.reset();
    repeat (cycles) @(posedge clk);
    #(CLOCK_HIGH / 2);
    rst_n = 1'b1;
  endtask

  `include "home_smoke.svh"
  `include "home_random.svh"
  `include "home_all_sharers.svh"
  `include "home_errors.svh"
  `include "home_reset_mid.svh"
  `include "home_registers.svh"
  `include "home_directed.svh"
  `include "home_actions.svh"
  `include "home_races.svh"
  `include "home_back_inval.svh"
  `include "home_capacity.svh"
  `include "home_owner_victim.svh"
  `include "home_review.svh"
  `include "home_model_cases.svh"
  `include "home_err_meet.svh"
  `include "home_measure.svh"
  `include "home_gate_mix.svh"

  task automatic summary();  /*verilator no_inline_task*/
    longint failed = checks_failed + bn_tb_pkg::errors;
    $display("%s: %0d cycles, %0d cache stores, %0d memory reads, %0d memory writes", test_name,
             cycle_count, truth.store_count, memories[HOME].reads, memories[HOME].writes);
    $display("%0d passed, %0d failed", checks_passed, failed);
  endtask

  task automatic watchdog();  /*verilator no_inline_task*/
    checks_failed++;
    summary();
    $display("TEST %s FAILED", test_name);
    $fatal(1, "watchdog: test %s still running after %0d cycles", test_name, cycle_budget);
  endtask

  task automatic finish_test();  /*verilator no_inline_task*/
    wait_cycles(SETTLE_CYCLES);
    check_value("cycles with a home port rule broken", rules_broken, 0);
    summary();
    if (checks_failed + bn_tb_pkg::errors == 0) begin
      $display("TEST %s PASSED", test_name);
      $finish;
    end else begin
      $display("TEST %s FAILED", test_name);
      $fatal(1, "test %s failed", test_name);
    end
  endtask

  initial begin
    longint budget;

    void'($value$plusargs("TEST=%s", test_name));
    void'($value$plusargs("SEED=%d", seed));
    void'($urandom(seed));
    system = new(SETS, MAX_OUT, HOME);
    net_ctl = new();
    memories[HOME] = new();
    for (int n = 0; n < NODES; n++) if (n != HOME) caches[n] = new(n);
    model = new(HOME, SETS, WAYS, system.cache_nodes);

    case (test_name)
      "random": cycle_budget = 120000;
      "reset_mid": cycle_budget = 60000;
      default: cycle_budget = 40000;
    endcase
    if ($value$plusargs("CYCLES=%d", budget)) cycle_budget = budget;
    $display("test %s, seed %0d, home %0d, SETS %0d WAYS %0d MAX_OUT %0d", test_name, seed, HOME,
             SETS, WAYS, MAX_OUT);

    power_on_reset();
    wait_start();

    case (test_name)
      "smoke": test_smoke();
      "random": test_random();
      "all_sharers": test_all_sharers();
      "errors": test_errors();
      "err_meet": test_err_meet();
      "reset_mid": test_reset_mid();
      "registers": test_registers();
      "actions": test_actions();
      "races": test_races();
      "back_inval": test_back_inval();
      "ways_held": test_ways_held();
      "owner_victim": test_owner_victim();
      "binv_entries": test_binv_entries();
      "table_full": test_table_full();
      "intake_full": test_intake_full();
      "victim_line": test_victim_line();
      "wake": test_wake();
      "reset_stale": test_reset_stale();
      "cex_comp_ack": test_cex_comp_ack();
      "cex_wb_data": test_cex_wb_data();
      "latency": test_latency();
      "lookup_rate": test_lookup_rate();
      "stream": test_stream();
      "snoops": test_snoops();
      "gate_mix": test_gate_mix();
      default: fail($sformatf("no test named %s", test_name));
    endcase

    finish_test();
  end

endmodule
