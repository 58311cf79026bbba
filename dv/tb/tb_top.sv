`timescale 1ns / 1ps

module tb_top #(
    parameter int MESH_X = 4,
    parameter int MESH_Y = 4,
    parameter int MESH_Z = 4
);
  import bn_ref_pkg::*;
  import bn_tb_pkg::*;

  localparam int NODES = MESH_X * MESH_Y * MESH_Z;
  localparam int COLUMNS = MESH_X * MESH_Y;
  localparam int NODE_W = 6;
  localparam int TAG_W = 8;
  localparam int ADDR_W = 40;
  localparam int MASK_W = 64;
  localparam int LINE_W = 512;
  localparam realtime CLOCK_HALF = 1.389ns;
  localparam int RESET_CYCLES = 5;
  localparam int SETTLE_CYCLES = 100;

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

  logic [NODES-1:0] req_tx_valid;
  logic [NODES-1:0] req_tx_ready;
  logic [NODES*NODE_W-1:0] req_tx_dst;
  logic [NODES*TAG_W-1:0] req_tx_tag;
  logic [NODES*ADDR_W-1:0] req_tx_addr;
  logic [NODES-1:0] req_rx_valid;
  logic [NODES-1:0] req_rx_ready;
  logic [NODES*NODE_W-1:0] req_rx_src;
  logic [NODES*TAG_W-1:0] req_rx_tag;
  logic [NODES*ADDR_W-1:0] req_rx_addr;

  logic [NODES-1:0] snp_tx_valid;
  logic [NODES-1:0] snp_tx_ready;
  logic [NODES*MASK_W-1:0] snp_tx_mask;
  logic [NODES*TAG_W-1:0] snp_tx_tag;
  logic [NODES*ADDR_W-1:0] snp_tx_addr;
  logic [NODES-1:0] snp_rx_valid;
  logic [NODES-1:0] snp_rx_ready;
  logic [NODES*NODE_W-1:0] snp_rx_src;
  logic [NODES*TAG_W-1:0] snp_rx_tag;
  logic [NODES*ADDR_W-1:0] snp_rx_addr;

  logic [NODES-1:0] rsp_tx_valid;
  logic [NODES-1:0] rsp_tx_ready;
  logic [NODES*NODE_W-1:0] rsp_tx_dst;
  logic [NODES*TAG_W-1:0] rsp_tx_tag;
  logic [NODES*ADDR_W-1:0] rsp_tx_addr;
  logic [NODES-1:0] rsp_tx_line;
  logic [NODES*LINE_W-1:0] rsp_tx_data;
  logic [NODES-1:0] rsp_rx_valid;
  logic [NODES-1:0] rsp_rx_ready;
  logic [NODES*NODE_W-1:0] rsp_rx_src;
  logic [NODES*TAG_W-1:0] rsp_rx_tag;
  logic [NODES*ADDR_W-1:0] rsp_rx_addr;
  logic [NODES-1:0] rsp_rx_line;
  logic [NODES*LINE_W-1:0] rsp_rx_data;

  longint cycle = 0;
  longint start_cycle = 0;
  longint cycle_budget = 100000;
  int release_edges = 0;
  logic running;
  event started;

  string test_name = "smoke";
  int seed = 1;

  bn_noc #(
      .MESH_X(MESH_X),
      .MESH_Y(MESH_Y),
      .MESH_Z(MESH_Z)
  ) dut (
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

  for (genvar n = 0; n < NODES; n++) begin : node
    bn_agent_bfm agent (
        .node(n),
        .clk(clk),
        .rst_n(rst_n),
        .running(running),
        .cycle(cycle),
        .req_tx_valid(req_tx_valid[n]),
        .req_tx_ready(req_tx_ready[n]),
        .req_tx_dst(req_tx_dst[n*NODE_W+:NODE_W]),
        .req_tx_tag(req_tx_tag[n*TAG_W+:TAG_W]),
        .req_tx_addr(req_tx_addr[n*ADDR_W+:ADDR_W]),
        .req_rx_valid(req_rx_valid[n]),
        .req_rx_ready(req_rx_ready[n]),
        .req_rx_src(req_rx_src[n*NODE_W+:NODE_W]),
        .req_rx_tag(req_rx_tag[n*TAG_W+:TAG_W]),
        .req_rx_addr(req_rx_addr[n*ADDR_W+:ADDR_W]),
        .snp_tx_valid(snp_tx_valid[n]),
        .snp_tx_ready(snp_tx_ready[n]),
        .snp_tx_mask(snp_tx_mask[n*MASK_W+:MASK_W]),
        .snp_tx_tag(snp_tx_tag[n*TAG_W+:TAG_W]),
        .snp_tx_addr(snp_tx_addr[n*ADDR_W+:ADDR_W]),
        .snp_rx_valid(snp_rx_valid[n]),
        .snp_rx_ready(snp_rx_ready[n]),
        .snp_rx_src(snp_rx_src[n*NODE_W+:NODE_W]),
        .snp_rx_tag(snp_rx_tag[n*TAG_W+:TAG_W]),
        .snp_rx_addr(snp_rx_addr[n*ADDR_W+:ADDR_W]),
        .rsp_tx_valid(rsp_tx_valid[n]),
        .rsp_tx_ready(rsp_tx_ready[n]),
        .rsp_tx_dst(rsp_tx_dst[n*NODE_W+:NODE_W]),
        .rsp_tx_tag(rsp_tx_tag[n*TAG_W+:TAG_W]),
        .rsp_tx_addr(rsp_tx_addr[n*ADDR_W+:ADDR_W]),
        .rsp_tx_line(rsp_tx_line[n]),
        .rsp_tx_data(rsp_tx_data[n*LINE_W+:LINE_W]),
        .rsp_rx_valid(rsp_rx_valid[n]),
        .rsp_rx_ready(rsp_rx_ready[n]),
        .rsp_rx_src(rsp_rx_src[n*NODE_W+:NODE_W]),
        .rsp_rx_tag(rsp_rx_tag[n*TAG_W+:TAG_W]),
        .rsp_rx_addr(rsp_rx_addr[n*ADDR_W+:ADDR_W]),
        .rsp_rx_line(rsp_rx_line[n]),
        .rsp_rx_data(rsp_rx_data[n*LINE_W+:LINE_W])
    );
  end

  // clock and reset edges
  always #(CLOCK_HALF) clk = ~clk;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_edges <= 0;
    end else if (release_edges < 2) begin
      release_edges <= release_edges + 1;
      if (release_edges == 1) begin
        start_cycle <= cycle;
        ->started;
      end
    end
  end

  assign running = rst_n && release_edges >= 2;

  // cycle count and watchdog
  always @(posedge clk) begin
    ->tick;
    cycle <= cycle + 1;
    reset_checks <= 1'b1;
    if (cycle == cycle_budget) begin
      $display("TEST %s FAILED (%0d errors)", test_name, errors + scoreboard.errors + 1);
      $fatal(1, "watchdog: test %s still running after %0d cycles", test_name, cycle_budget);
    end
  end

  // timing helpers
  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // returns just after E2, so the caller acts in the first cycle of operation
  task automatic wait_start();
    @(started);
  endtask

  function automatic void check_reset_outputs(string when);
    if (req_tx_ready !== '0 || snp_tx_ready !== '0 || rsp_tx_ready !== '0) begin
      fail({when, ": a send ready is not low"});
    end
    if (req_rx_valid !== '0 || snp_rx_valid !== '0 || rsp_rx_valid !== '0) begin
      fail({when, ": a receive valid is not low"});
    end
    if (pready !== 1'b0) fail({when, ": pready is not low"});
  endfunction

  // assert between edges, then release between edges after the given cycles
  task automatic reset_block(int cycles, realtime assert_offset = CLOCK_HALF / 2,
                             realtime release_offset = CLOCK_HALF / 2);
    @(posedge clk);
    #(assert_offset);
    rst_n = 1'b0;
    #(0.1ns);
    check_reset_outputs("just after reset was asserted");
    for (int n = 0; n < NODES; n++) agents[n].flush();
    scoreboard.drop_all();
    repeat (cycles) @(posedge clk);
    #(release_offset);
    rst_n = 1'b1;
  endtask

  function automatic realtime random_offset();
    return 1ps * $urandom_range(100, 2600);
  endfunction

  // short names for the helpers
  function automatic bit [39:0] fresh_addr();
    return bn_tb::fresh_addr();
  endfunction

  function automatic bit [7:0] random_tag();
    return bn_tb::random_tag();
  endfunction

  function automatic bit [511:0] random_line();
    return bn_tb::random_line();
  endfunction

  function automatic int random_node();
    return bn_tb::random_node();
  endfunction

  function automatic bit [63:0] mesh_mask();
    return bn_tb::mesh_mask();
  endfunction

  function automatic bit [63:0] random_mask(int count);
    return bn_tb::random_mask(count);
  endfunction

  function automatic void send_req(int src, int dst, bit [39:0] addr);
    bn_tb::send_req(src, dst, addr);
  endfunction

  function automatic void send_snp(int src, bit [63:0] mask, bit [39:0] addr);
    bn_tb::send_snp(src, mask, addr);
  endfunction

  function automatic void send_rsp(int src, int dst, bit line, bit [39:0] addr);
    bn_tb::send_rsp(src, dst, line, addr);
  endfunction

  function automatic void send_random(int src, int snp_max);
    bn_tb::send_random(src, snp_max);
  endfunction

  function automatic int random_snoop_size();
    return bn_tb::random_snoop_size();
  endfunction

  function automatic message_t make_message(int cls, int src, int dst, bit [63:0] mask, bit line);
    return bn_tb::make_message(cls, src, dst, mask, line);
  endfunction

  function automatic void top_up(int n, bit mixed);
    bn_tb::top_up(n, mixed);
  endfunction

  function automatic void set_rx_all(int mode, int percent = 100);
    bn_tb::set_rx_all(mode, percent);
  endfunction

  function automatic void set_rx_random(int low, int high);
    bn_tb::set_rx_random(low, high);
  endfunction

  function automatic void start_logs();
    bn_tb::start_logs();
  endfunction

  function automatic void stop_logs();
    bn_tb::stop_logs();
  endfunction

  function automatic int rx_logged();
    return bn_tb::rx_logged();
  endfunction

  function automatic int queued_all();
    return bn_tb::queued_all();
  endfunction

  function automatic longint tx_flits_all();
    return bn_tb::tx_flits_all();
  endfunction

  function automatic longint accept_cycle_of(int src, bit [39:0] addr);
    return bn_tb::accept_cycle_of(src, addr);
  endfunction

  function automatic int find_rx(int node, int src, bit [39:0] addr, ref message_t found);
    return bn_tb::find_rx(node, src, addr, found);
  endfunction

  function automatic void check_copy(message_t tx, int node, string what);
    bn_tb::check_copy(tx, node, what);
  endfunction

  function automatic int opposite_port(int p);
    return bn_tb::opposite_port(p);
  endfunction

  function automatic void route_ports(int s, int d, ref int keys[$]);
    bn_tb::route_ports(s, d, keys);
  endfunction

  task automatic wait_rx_logged(int count, int budget, string what);
    bn_tb::wait_rx_logged(count, budget, what);
  endtask

  task automatic drain(int budget, string what);
    bn_tb::drain(budget, what);
  endtask

  task automatic probe(message_t tx, string what);
    bn_tb::probe(tx, what);
  endtask

  task automatic offer_load(input bit mixed, input int warmup, input int window, output real rate);
    bn_tb::offer_load(mixed, warmup, window, rate);
  endtask

  `include "smoke.svh"
  `include "latency_pairs.svh"
  `include "broadcast.svh"
  `include "throughput.svh"
  `include "random_mixed.svh"
  `include "self_mask.svh"
  `include "stalled_bcast.svh"
  `include "blocked_branch.svh"
  `include "rsp_queue.svh"
  `include "line_multihop.svh"
  `include "idle_credit.svh"
  `include "reset_first_cycle.svh"
  `include "reset_mid.svh"
  `include "apb_errors.svh"
  `include "epoch_tasks.svh"
  `include "mode_changes.svh"
  `include "retire_column.svh"
  `include "go_errors.svh"
  `include "go_stalled.svh"
  `include "counters.svh"
  `include "err_same_cycle.svh"
  `include "worked_example.svh"
  `include "cp_cases.svh"
  `include "cp_busy_contact.svh"
  `include "cp_go_recycle.svh"
  `include "cp_random.svh"
  `include "drain_ejection.svh"
  `include "reset_in_change.svh"
  `include "go_in_change.svh"
  `include "gate_mix.svh"

  task automatic finish_test();
    int total;
    wait_cycles(SETTLE_CYCLES);
    scoreboard.check_done();
    scoreboard.report();
    $display("%s: %0d cycles", test_name, cycle - start_cycle);
    total = errors + scoreboard.errors;
    if (total == 0) begin
      $display("TEST %s PASSED", test_name);
      $finish;
    end else begin
      $display("TEST %s FAILED (%0d errors)", test_name, total);
      $fatal(1, "test %s: %0d errors", test_name, total);
    end
  endtask

  initial begin
    longint budget;

    void'($value$plusargs("TEST=%s", test_name));
    void'($value$plusargs("SEED=%d", seed));
    void'($urandom(seed));
    mesh_cfg = reset_cfg(MESH_X, MESH_Y, MESH_Z);
    nodes = NODES;
    scoreboard = new(mesh_cfg);
    for (int n = 0; n < NODES; n++) void'(agent_of(n));

    case (test_name)
      "latency_pairs", "mode_changes", "retire_column", "cp_cases": cycle_budget = 60000;
      "counters": cycle_budget = 80000;
      "throughput", "idle_credit", "reset_mid", "random_mixed": cycle_budget = 80000;
      default: cycle_budget = 40000;
    endcase
    if ($value$plusargs("CYCLES=%d", budget)) cycle_budget = budget;
    $display("test %s, seed %0d, mesh %0dx%0dx%0d", test_name, seed, MESH_X, MESH_Y, MESH_Z);

    // power-on reset, asserted after time zero as a falling edge, also in a two-state start
    #(0.1ns);
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    #(CLOCK_HALF / 2);
    rst_n = 1'b1;
    wait_start();

    case (test_name)
      "smoke": test_smoke();
      "latency_pairs": test_latency_pairs();
      "broadcast": test_broadcast();
      "throughput": test_throughput();
      "random_mixed": test_random_mixed();
      "self_mask": test_self_mask();
      "stalled_bcast": test_stalled_bcast();
      "blocked_branch": test_blocked_branch();
      "rsp_queue": test_rsp_queue();
      "line_multihop": test_line_multihop();
      "idle_credit": test_idle_credit();
      "reset_first_cycle": test_reset_first_cycle();
      "reset_mid": test_reset_mid();
      "apb_errors": test_apb_errors();
      "mode_changes": test_mode_changes();
      "retire_column": test_retire_column();
      "go_errors": test_go_errors();
      "go_stalled": test_go_stalled();
      "counters": test_counters();
      "err_same_cycle": test_err_same_cycle();
      "worked_example": test_worked_example();
      "cp_cases": test_cp_cases();
      "cp_busy_contact": test_cp_busy_contact();
      "cp_go_recycle": test_cp_go_recycle();
      "cp_random": test_cp_random();
      "drain_ejection": test_drain_ejection();
      "reset_in_change": test_reset_in_change();
      "go_in_change": test_go_in_change();
      "gate_mix": test_gate_mix();
      default: fail($sformatf("no test named %s", test_name));
    endcase

    finish_test();
  end

endmodule
