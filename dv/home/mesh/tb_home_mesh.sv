`timescale 1ns / 1ps

module tb_home_mesh;
  import bn_home_ref_pkg::*;
  import bn_home_tb_pkg::*;

  localparam int SETS = 256;
  localparam int WAYS = 8;
  localparam int MAX_OUT = 2;
  localparam int MESH_X = 4;
  localparam int MESH_Y = 4;
  localparam int MESH_Z = 4;
  localparam int HOMES = 4;
  localparam int SLICE_MASK = HOMES - 1;

  // SLICE.ID of a home is its index in this list; none is a holder in the worked example
  localparam int HOME_NODES[HOMES] = '{10, 29, 45, 54};

  localparam realtime CLOCK_HIGH = 1.388ns;
  localparam realtime CLOCK_LOW = 1.389ns;
  localparam int RESET_CYCLES = 6;
  localparam int SETTLE_CYCLES = 40;
  localparam int CALM_CYCLES = 12;

  function automatic bit [63:0] home_mask();
    bit [63:0] mask = '0;
    foreach (HOME_NODES[h]) mask[HOME_NODES[h]] = 1'b1;
    return mask;
  endfunction

  localparam bit [63:0] HOME_MASK = home_mask();

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  // mesh APB
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;

  // home APB, one master with a select per home
  logic home_psel;
  logic home_penable;
  logic home_pwrite;
  logic [11:0] home_paddr;
  logic [31:0] home_pwdata;
  logic [31:0] home_prdata;
  logic home_pready;
  logic home_pslverr;
  logic [HOMES-1:0] slice_psel;
  logic [HOMES*32-1:0] slice_prdata;
  logic [HOMES-1:0] slice_pready;
  logic [HOMES-1:0] slice_pslverr;
  int home_select = 0;
  semaphore home_bus = new(1);

  // agent lanes, node n in lane n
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
  longint cycle_budget = 100000;
  int release_edges = 0;
  logic running;
  event started;

  string test_name = "mesh_modes";
  int seed = 1;
  bn_home_ref models[HOMES];
  logic [HOMES*64-1:0] rules_broken;
  bit [HOMES-1:0] memory_idle;

  bn_noc #(
      .MESH_X(MESH_X),
      .MESH_Y(MESH_Y),
      .MESH_Z(MESH_Z)
  ) noc (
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
      .rsp_rx_data(rsp_rx_data)
  );

  bn_apb_bfm noc_apb (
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

  bn_apb_bfm home_apb (
      .clk(clk),
      .rst_n(rst_n),
      .running(running),
      .psel(home_psel),
      .penable(home_penable),
      .pwrite(home_pwrite),
      .paddr(home_paddr),
      .pwdata(home_pwdata),
      .prdata(home_prdata),
      .pready(home_pready),
      .pslverr(home_pslverr)
  );

  // home select and memory state per slice
  for (genvar h = 0; h < HOMES; h++) begin : slice
    assign slice_psel[h] = home_psel && home_select == h;

    always @(posedge clk) memory_idle[h] <= agents.home[h].mem.idle();
  end

  assign home_prdata  = slice_prdata[home_select*32+:32];
  assign home_pready  = slice_pready[home_select];
  assign home_pslverr = slice_pslverr[home_select];

  // homes with their memories and monitors, a cache on every other node
  bn_home_agents #(
      .SETS(SETS),
      .WAYS(WAYS),
      .MAX_OUT(MAX_OUT),
      .NODES(NODES),
      .HOMES(HOMES),
      .HOME_NODES(HOME_NODES)
  ) agents (
      .models(models),
      .clk(clk),
      .rst_n(rst_n),
      .psel(slice_psel),
      .penable(home_penable),
      .pwrite(home_pwrite),
      .paddr(home_paddr),
      .pwdata(home_pwdata),
      .prdata(slice_prdata),
      .pready(slice_pready),
      .pslverr(slice_pslverr),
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
      .release_edge(),
      .rules_broken(rules_broken)
  );

  always @(posedge clk) begin
    cycle_count++;
    now = cycle_count;
    bn_home_tb_pkg::cycle = cycle_count;
    bn_tb_pkg::reset_checks <= 1'b1;
    if (cycle_count == cycle_budget) watchdog();
    if (running) watch_network();
  end

  `include "home_bench.svh"

  // Network scoreboard: every send is expected once at its receivers with its own fields. REQ and
  // RSP keep their order per source and destination, snoop copies may arrive in any order.
  hmsg_t req_flight[int][$];
  hmsg_t rsp_flight[int][$];
  int snp_flight[bit [59:0]];
  longint sent[NUM_CLASSES];
  longint delivered[NUM_CLASSES];
  longint in_flight = 0;
  longint stray = 0;
  hmsg_t home_snoops[$];
  int widest_snoop = 0;

  function automatic bit [59:0] snoop_key(int src, int dst, bit [7:0] tag, bit [39:0] addr);
    return {6'(src), 6'(dst), tag, addr};
  endfunction

  function automatic void network_fail(string text);
    stray++;
    fail(text);
  endfunction

  function automatic void take_send(int cls, int src, int dst, bit [63:0] mask, bit [7:0] tag,
                                    bit [39:0] addr, bit line, bit [511:0] data);
    hmsg_t m = make_msg(cls, src, dst, tag, addr, line, data);
    m.mask  = mask;
    m.stamp = cycle_count;
    sent[cls]++;
    case (cls)
      CLS_REQ: begin
        req_flight[src*NODES+dst].push_back(m);
        in_flight++;
      end
      CLS_RSP: begin
        rsp_flight[src*NODES+dst].push_back(m);
        in_flight++;
      end
      default: begin
        if (mask == 0) network_fail($sformatf("node %0d sends a snoop with an empty mask", src));
        for (int d = 0; d < NODES; d++) begin
          if (!mask[d]) continue;
          snp_flight[snoop_key(src, d, tag, addr)]++;
          in_flight++;
        end
        if (HOME_MASK[src]) home_snoops.push_back(m);
        if (count_bits(mask) > widest_snoop) widest_snoop = count_bits(mask);
      end
    endcase
  endfunction

  function automatic void take_delivery(int cls, int src, int dst, bit [7:0] tag, bit [39:0] addr,
                                        bit line, bit [511:0] data);
    hmsg_t head;
    int pair = src * NODES + dst;
    string what = $sformatf(
        "%s from %0d to %0d tag %02h 0x%010h",
        cls == CLS_REQ ? "REQ" : (cls == CLS_SNP ? "SNP" : "RSP"),
        src,
        dst,
        tag,
        addr
    );
    delivered[cls]++;
    if (cls == CLS_SNP) begin
      bit [59:0] key = snoop_key(src, dst, tag, addr);
      if (!snp_flight.exists(key) || snp_flight[key] == 0) begin
        network_fail({what, " was never sent to that node, or arrived twice"});
        return;
      end
      snp_flight[key]--;
      if (snp_flight[key] == 0) snp_flight.delete(key);
      in_flight--;
      pass();
      return;
    end
    if (cls == CLS_REQ ? !req_flight.exists(
            pair
        ) || req_flight[pair].size() == 0 : !rsp_flight.exists(
            pair
        ) || rsp_flight[pair].size() == 0) begin
      network_fail({what, " arrived with nothing in flight on its pair"});
      return;
    end
    head = cls == CLS_REQ ? req_flight[pair].pop_front() : rsp_flight[pair].pop_front();
    in_flight--;
    if (head.tag != tag || head.addr != addr || head.line != line ||
        (line && head.data != data)) begin
      network_fail($sformatf(
                   "%s differs from the next one sent on its pair (tag %02h 0x%010h line %0b)",
                   what,
                   head.tag,
                   head.addr,
                   head.line
                   ));
    end else begin
      pass();
    end
  endfunction

  function automatic void watch_network();
    for (int n = 0; n < NODES; n++) begin
      if (req_tx_valid[n] && req_tx_ready[n]) begin
        take_send(CLS_REQ, n, req_tx_dst[n*6+:6], '0, req_tx_tag[n*8+:8], req_tx_addr[n*40+:40],
                  1'b0, '0);
      end
      if (snp_tx_valid[n] && snp_tx_ready[n]) begin
        take_send(CLS_SNP, n, -1, snp_tx_mask[n*64+:64], snp_tx_tag[n*8+:8], snp_tx_addr[n*40+:40],
                  1'b0, '0);
      end
      if (rsp_tx_valid[n] && rsp_tx_ready[n]) begin
        take_send(CLS_RSP, n, rsp_tx_dst[n*6+:6], '0, rsp_tx_tag[n*8+:8], rsp_tx_addr[n*40+:40],
                  rsp_tx_line[n], rsp_tx_data[n*512+:512]);
      end
    end
    for (int n = 0; n < NODES; n++) begin
      if (req_rx_valid[n] && req_rx_ready[n]) begin
        if (!HOME_MASK[n]) network_fail($sformatf("cache %0d receives a REQ", n));
        take_delivery(CLS_REQ, req_rx_src[n*6+:6], n, req_rx_tag[n*8+:8], req_rx_addr[n*40+:40],
                      1'b0, '0);
      end
      if (snp_rx_valid[n] && snp_rx_ready[n]) begin
        if (HOME_MASK[n]) network_fail($sformatf("home %0d receives a snoop", n));
        take_delivery(CLS_SNP, snp_rx_src[n*6+:6], n, snp_rx_tag[n*8+:8], snp_rx_addr[n*40+:40],
                      1'b0, '0);
      end
      if (rsp_rx_valid[n] && rsp_rx_ready[n]) begin
        take_delivery(CLS_RSP, rsp_rx_src[n*6+:6], n, rsp_rx_tag[n*8+:8], rsp_rx_addr[n*40+:40],
                      rsp_rx_line[n], rsp_rx_data[n*512+:512]);
      end
    end
  endfunction

  function automatic void check_network_empty(string what);
    int shown = 0;
    check_value({what, ": messages still in the network"}, in_flight, 0);
    foreach (req_flight[pair, i]) begin
      if (shown++ < 5) begin
        $display("  lost REQ %0d->%0d 0x%010h sent at cycle %0d", pair / NODES, pair % NODES,
                 req_flight[pair][i].addr, req_flight[pair][i].stamp);
      end
    end
    foreach (rsp_flight[pair, i]) begin
      if (shown++ < 10) begin
        $display("  lost RSP %0d->%0d 0x%010h sent at cycle %0d", pair / NODES, pair % NODES,
                 rsp_flight[pair][i].addr, rsp_flight[pair][i].stamp);
      end
    end
    foreach (snp_flight[key]) begin
      if (shown++ < 15) begin
        $display("  lost SNP %0d->%0d 0x%010h, %0d copies", key[59:54], key[53:48], key[39:0],
                 snp_flight[key]);
      end
    end
  endfunction

  `include "mesh_tasks.svh"
  `include "mesh_modes.svh"
  `include "mesh_epochs.svh"
  `include "mesh_worked_example.svh"

  task automatic summary();
    longint failed = checks_failed + bn_tb_pkg::errors;
    longint reads = 0;
    longint writes = 0;
    foreach (HOME_NODES[h]) begin
      reads += memories[HOME_NODES[h]].reads;
      writes += memories[HOME_NODES[h]].writes;
    end
    $display("%s: %0d cycles, %0d cache stores, %0d memory reads, %0d memory writes", test_name,
             cycle_count, truth.store_count, reads, writes);
    $display("%s: %0d REQ, %0d SNP sends with %0d copies, %0d RSP delivered", test_name,
             delivered[CLS_REQ], sent[CLS_SNP], delivered[CLS_SNP], delivered[CLS_RSP]);
    foreach (HOME_NODES[h]) begin
      $display("%s: home %0d, %0d lookups, %0d back-invalidations, %0d snoops", test_name,
               HOME_NODES[h], models[h].lookups, models[h].counts[CNT_BACK_INVALS],
               models[h].counts[CNT_SNOOPS]);
    end
    $display("%0d passed, %0d failed", checks_passed, failed);
  endtask

  task automatic watchdog();
    checks_failed++;
    summary();
    $display("TEST %s FAILED", test_name);
    $fatal(1, "watchdog: test %s still running after %0d cycles", test_name, cycle_budget);
  endtask

  task automatic finish_test();
    longint broken = 0;
    wait_cycles(SETTLE_CYCLES);
    for (int h = 0; h < HOMES; h++) broken += longint'(rules_broken[h*64+:64]);
    check_value("cycles with a home port rule broken", broken, 0);
    check_value("network faults", stray, 0);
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
    system = new(SETS, MAX_OUT, HOME_NODES[0]);
    system.slice_mask = 3'(SLICE_MASK);
    for (int s = 0; s < 8; s++) system.slice_home[s] = HOME_NODES[s&SLICE_MASK];
    system.home_nodes  = HOME_MASK;
    system.cache_nodes = ~HOME_MASK;
    for (int n = 0; n < NODES; n++) if (!HOME_MASK[n]) caches[n] = new(n);
    foreach (HOME_NODES[h]) begin
      memories[HOME_NODES[h]] = new();
      models[h] = new(HOME_NODES[h], SETS, WAYS, system.cache_nodes);
    end
    foreach (sent[c]) begin
      sent[c] = 0;
      delivered[c] = 0;
    end

    case (test_name)
      "mesh_worked_example": cycle_budget = 30000;
      "mesh_epochs": cycle_budget = 60000;
      default: cycle_budget = 100000;
    endcase
    if ($value$plusargs("CYCLES=%d", budget)) cycle_budget = budget;
    $display("test %s, seed %0d, mesh %0dx%0dx%0d, homes %0d %0d %0d %0d", test_name, seed, MESH_X,
             MESH_Y, MESH_Z, HOME_NODES[0], HOME_NODES[1], HOME_NODES[2], HOME_NODES[3]);

    power_on_reset();
    wait_start();
    program_slices();

    case (test_name)
      "mesh_modes": test_mesh_modes();
      "mesh_epochs": test_mesh_epochs();
      "mesh_worked_example": test_mesh_worked_example();
      default: fail($sformatf("no test named %s", test_name));
    endcase

    finish_test();
  end

endmodule
