module tb_alloc;
  import tb_alloc_pkg::*;

  // corner router of a 2x2x2 mesh: Local, East, North and Up
  localparam logic [NUM_PORTS-1:0] PORT_EN_CORNER = 7'b0101011;
  localparam int CLK_HALF = 5;
  localparam int LINE_LEN = LINE_FLITS + 1;
  localparam int DRAIN_MAX = 4000;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #CLK_HALF clk = ~clk;
  end

  // stimulus
  logic [NUM_REQ-1:0] front_valid;
  logic [NUM_REQ*NUM_PORTS-1:0] front_res;
  logic [NUM_REQ-1:0] front_head;
  logic [NUM_REQ-1:0] front_tail;
  logic [NUM_REQ-1:0] credit_ok;

  // allocator with every port
  logic [NUM_PORTS-1:0] al_in_gnt_s2;
  logic [NUM_PORTS*VC_W-1:0] al_in_vc_s2;
  logic [NUM_PORTS*NUM_PORTS-1:0] al_in_ports_s2;
  logic [NUM_PORTS-1:0] al_out_gnt_s2;
  logic [NUM_PORTS*PORT_W-1:0] al_out_in_s2;
  logic [NUM_PORTS*VC_W-1:0] al_out_vc_s2;
  logic al_busy;

  logic [NUM_PORTS-1:0] exp_in_gnt;
  logic [NUM_PORTS*VC_W-1:0] exp_in_vc;
  logic [NUM_PORTS*NUM_PORTS-1:0] exp_in_ports;
  logic [NUM_PORTS-1:0] exp_out_gnt;
  logic [NUM_PORTS*PORT_W-1:0] exp_out_in;
  logic [NUM_PORTS*VC_W-1:0] exp_out_vc;
  logic exp_busy;

  // allocator of a corner router, fed the same fronts and credits
  logic [NUM_PORTS-1:0] cr_in_gnt_s2;
  logic [NUM_PORTS*VC_W-1:0] cr_in_vc_s2;
  logic [NUM_PORTS*NUM_PORTS-1:0] cr_in_ports_s2;
  logic [NUM_PORTS-1:0] cr_out_gnt_s2;
  logic [NUM_PORTS*PORT_W-1:0] cr_out_in_s2;
  logic [NUM_PORTS*VC_W-1:0] cr_out_vc_s2;
  logic cr_busy;

  logic [NUM_PORTS-1:0] cr_exp_in_gnt;
  logic [NUM_PORTS*VC_W-1:0] cr_exp_in_vc;
  logic [NUM_PORTS*NUM_PORTS-1:0] cr_exp_in_ports;
  logic [NUM_PORTS-1:0] cr_exp_out_gnt;
  logic [NUM_PORTS*PORT_W-1:0] cr_exp_out_in;
  logic [NUM_PORTS*VC_W-1:0] cr_exp_out_vc;
  logic cr_exp_busy;

  bn_alloc u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .iu_front_valid_s2(front_valid),
      .iu_front_res_s2(front_res),
      .iu_front_head_s2(front_head),
      .iu_front_tail_s2(front_tail),
      .ou_credit_ok_s2(credit_ok),
      .al_in_gnt_s2(al_in_gnt_s2),
      .al_in_vc_s2(al_in_vc_s2),
      .al_in_ports_s2(al_in_ports_s2),
      .al_out_gnt_s2(al_out_gnt_s2),
      .al_out_in_s2(al_out_in_s2),
      .al_out_vc_s2(al_out_vc_s2),
      .al_busy(al_busy)
  );

  tb_alloc_model u_model (
      .clk(clk),
      .rst_n(rst_n),
      .front_valid(front_valid),
      .front_res(front_res),
      .front_head(front_head),
      .front_tail(front_tail),
      .credit_ok(credit_ok),
      .exp_in_gnt(exp_in_gnt),
      .exp_in_vc(exp_in_vc),
      .exp_in_ports(exp_in_ports),
      .exp_out_gnt(exp_out_gnt),
      .exp_out_in(exp_out_in),
      .exp_out_vc(exp_out_vc),
      .exp_busy(exp_busy)
  );

  tb_alloc_monitor #(
      .NAME("full")
  ) u_monitor (
      .clk(clk),
      .rst_n(rst_n),
      .front_valid(front_valid),
      .front_res(front_res),
      .front_head(front_head),
      .front_tail(front_tail),
      .credit_ok(credit_ok),
      .in_gnt(al_in_gnt_s2),
      .in_vc(al_in_vc_s2),
      .in_ports(al_in_ports_s2),
      .out_gnt(al_out_gnt_s2),
      .out_in(al_out_in_s2),
      .out_vc(al_out_vc_s2),
      .busy(al_busy),
      .exp_in_gnt(exp_in_gnt),
      .exp_in_vc(exp_in_vc),
      .exp_in_ports(exp_in_ports),
      .exp_out_gnt(exp_out_gnt),
      .exp_out_in(exp_out_in),
      .exp_out_vc(exp_out_vc),
      .exp_busy(exp_busy)
  );

  bn_alloc #(
      .PORT_EN(PORT_EN_CORNER)
  ) u_dut_corner (
      .clk(clk),
      .rst_n(rst_n),
      .iu_front_valid_s2(front_valid),
      .iu_front_res_s2(front_res),
      .iu_front_head_s2(front_head),
      .iu_front_tail_s2(front_tail),
      .ou_credit_ok_s2(credit_ok),
      .al_in_gnt_s2(cr_in_gnt_s2),
      .al_in_vc_s2(cr_in_vc_s2),
      .al_in_ports_s2(cr_in_ports_s2),
      .al_out_gnt_s2(cr_out_gnt_s2),
      .al_out_in_s2(cr_out_in_s2),
      .al_out_vc_s2(cr_out_vc_s2),
      .al_busy(cr_busy)
  );

  tb_alloc_model #(
      .PORT_EN(PORT_EN_CORNER)
  ) u_model_corner (
      .clk(clk),
      .rst_n(rst_n),
      .front_valid(front_valid),
      .front_res(front_res),
      .front_head(front_head),
      .front_tail(front_tail),
      .credit_ok(credit_ok),
      .exp_in_gnt(cr_exp_in_gnt),
      .exp_in_vc(cr_exp_in_vc),
      .exp_in_ports(cr_exp_in_ports),
      .exp_out_gnt(cr_exp_out_gnt),
      .exp_out_in(cr_exp_out_in),
      .exp_out_vc(cr_exp_out_vc),
      .exp_busy(cr_exp_busy)
  );

  tb_alloc_monitor #(
      .NAME("corner"),
      .PORT_EN(PORT_EN_CORNER)
  ) u_monitor_corner (
      .clk(clk),
      .rst_n(rst_n),
      .front_valid(front_valid),
      .front_res(front_res),
      .front_head(front_head),
      .front_tail(front_tail),
      .credit_ok(credit_ok),
      .in_gnt(cr_in_gnt_s2),
      .in_vc(cr_in_vc_s2),
      .in_ports(cr_in_ports_s2),
      .out_gnt(cr_out_gnt_s2),
      .out_in(cr_out_in_s2),
      .out_vc(cr_out_vc_s2),
      .busy(cr_busy),
      .exp_in_gnt(cr_exp_in_gnt),
      .exp_in_vc(cr_exp_in_vc),
      .exp_in_ports(cr_exp_in_ports),
      .exp_out_gnt(cr_exp_out_gnt),
      .exp_out_in(cr_exp_out_in),
      .exp_out_vc(cr_exp_out_vc),
      .exp_busy(cr_exp_busy)
  );

  // input VC buffers and output credits of the full allocator
  flit_t vc_queue[NUM_PORTS][NUM_VC][$];
  int credit[NUM_PORTS][NUM_VC];
  longint credit_return[NUM_PORTS][NUM_VC][$];
  bit credit_freeze[NUM_PORTS];
  bit credit_block[NUM_PORTS][NUM_VC];
  bit credit_unlimited;
  int return_min;
  int return_max;
  longint cycle;
  int next_packet;
  int flits_pushed;
  int flits_popped;

  // random traffic
  bit traffic_on;
  int load_permille;
  int multicast_pct;
  int line_pct;
  int bubble_max;
  int queue_max;
  bit [NUM_VC-1:0] traffic_vcs;

  // last sampled cycle
  logic [NUM_PORTS-1:0] s_in_gnt;
  logic [NUM_PORTS*VC_W-1:0] s_in_vc;
  logic [NUM_PORTS*NUM_PORTS-1:0] s_in_ports;
  logic [NUM_PORTS-1:0] s_out_gnt;
  logic [NUM_PORTS*PORT_W-1:0] s_out_in;
  logic [NUM_PORTS*VC_W-1:0] s_out_vc;
  logic s_busy;
  logic [NUM_REQ-1:0] s_head;
  logic [NUM_REQ-1:0] s_tail;
  logic [NUM_PORTS-1:0] s_cr_in_gnt;
  logic [NUM_PORTS-1:0] s_cr_out_gnt;
  logic s_valid;

  int env_errors;
  int passed;
  int failed;
  int test_base;
  string test_name;

  function automatic int total_errors();
    return env_errors + u_monitor.errors + u_monitor_corner.errors;
  endfunction

  function automatic void check(bit ok, string what);
    if (!ok) begin
      env_errors++;
      if (env_errors <= 40) $display("%0t %s: %s", $time, test_name, what);
    end
  endfunction

  task automatic begin_test(string name);
    test_name = name;
    test_base = total_errors();
  endtask

  task automatic end_test();
    if (total_errors() == test_base) begin
      passed++;
      $display("PASS %s", test_name);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", test_name, total_errors() - test_base);
    end
  endtask

  // port and VC helpers
  function automatic bit [NUM_PORTS-1:0] port_bit(int p);
    return NUM_PORTS'(1) << p;
  endfunction

  function automatic int out_in(int p);
    return s_out_in[p*PORT_W+:PORT_W];
  endfunction

  function automatic int out_vc(int p);
    return s_out_vc[p*VC_W+:VC_W];
  endfunction

  function automatic bit [NUM_PORTS-1:0] in_ports(int i);
    return s_in_ports[i*NUM_PORTS+:NUM_PORTS];
  endfunction

  function automatic bit queues_empty();
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int v = 0; v < NUM_VC; v++) begin
        if (vc_queue[i][v].size() != 0) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic bit credits_full();
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int o = 0; o < NUM_VC; o++) begin
        if (reachable(p, o) && credit[p][o] != credit_depth(p, o)) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // many tasks call these two, and their loops run to variable bounds so
  // that Verilator does not unroll a copy into every caller
  int port_count;
  int vc_count;

  task automatic env_clear();
    for (int p = 0; p < port_count; p++) begin
      credit_freeze[p] = 1'b0;
      for (int v = 0; v < vc_count; v++) begin
        vc_queue[p][v].delete();
        credit_return[p][v].delete();
        credit[p][v] = credit_depth(p, v);
        credit_block[p][v] = 1'b0;
      end
    end
    credit_unlimited = 1'b0;
    return_min = 1;
    return_max = 1;
    traffic_on = 1'b0;
    flits_pushed = 0;
    flits_popped = 0;
  endtask

  task automatic drive();
    for (int i = 0; i < port_count; i++) begin
      for (int v = 0; v < vc_count; v++) begin
        int n;
        n = i * NUM_VC + v;
        if (vc_queue[i][v].size() != 0 && vc_queue[i][v][0].arrive <= cycle) begin
          front_valid[n] = 1'b1;
          front_head[n] = vc_queue[i][v][0].head;
          front_tail[n] = vc_queue[i][v][0].tail;
          front_res[n*NUM_PORTS+:NUM_PORTS] = vc_queue[i][v][0].res;
        end else begin
          // fields of an empty VC carry noise
          front_valid[n] = 1'b0;
          front_head[n] = 1'($urandom);
          front_tail[n] = 1'($urandom);
          front_res[n*NUM_PORTS+:NUM_PORTS] = NUM_PORTS'($urandom);
        end
      end
    end
    for (int p = 0; p < port_count; p++) begin
      for (int o = 0; o < vc_count; o++) begin
        if (!reachable(p, o)) credit_ok[p*NUM_VC+o] = 1'($urandom);
        else if (credit_unlimited) credit_ok[p*NUM_VC+o] = 1'b1;
        else credit_ok[p*NUM_VC+o] = credit[p][o] != 0 && !credit_block[p][o];
      end
    end
  endtask

  task automatic push_flit(int i, int v, bit head, bit tail, bit [NUM_PORTS-1:0] res,
                           longint arrive);
    flit_t flit;
    flit.head = head;
    flit.tail = tail;
    flit.res = res;
    flit.arrive = arrive;
    flit.packet = next_packet;
    vc_queue[i][v].push_back(flit);
    flits_pushed++;
  endtask

  task automatic push_single(int i, int v, bit [NUM_PORTS-1:0] res);
    push_flit(i, v, 1'b1, 1'b1, res, cycle);
    next_packet++;
  endtask

  // line response: a head, body flits and a tail, spaced by up to gap_max idle cycles
  task automatic push_line(int i, int v, bit [NUM_PORTS-1:0] res, int gap_max, int delay = 0);
    longint arrive;
    arrive = cycle + delay;
    for (int k = 0; k < LINE_LEN; k++) begin
      if (k != 0) arrive += $urandom_range(gap_max, 0);
      push_flit(i, v, k == 0, k == LINE_LEN - 1, res, arrive);
    end
    next_packet++;
  endtask

  task automatic apply_grants();
    for (int i = 0; i < NUM_PORTS; i++) begin
      int v;
      if (!s_in_gnt[i]) continue;
      v = s_in_vc[i*VC_W+:VC_W];
      if (vc_queue[i][v].size() == 0 || vc_queue[i][v][0].arrive > cycle) begin
        check(1'b0, $sformatf("input %0d vc %0d granted with no flit", i, v));
        continue;
      end
      check((in_ports(i) & ~vc_queue[i][v][0].res) == 0, $sformatf(
            "input %0d vc %0d won ports %b outside residual %b",
            i,
            v,
            in_ports(
                i
            ),
            vc_queue[i][v][0].res
            ));
      vc_queue[i][v][0].res &= ~in_ports(i);
      if (vc_queue[i][v][0].res == 0) begin
        void'(vc_queue[i][v].pop_front());
        flits_popped++;
      end
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      int o;
      if (!s_out_gnt[p]) continue;
      o = out_vc(p);
      if (credit_unlimited) continue;
      credit[p][o]--;
      check(credit[p][o] >= 0, $sformatf("output %0d vc %0d granted without a credit", p, o));
      credit_return[p][o].push_back(cycle + $urandom_range(return_max, return_min));
    end
  endtask

  task automatic return_credits();
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (credit_freeze[p]) continue;
      for (int o = 0; o < NUM_VC; o++) begin
        while (credit_return[p][o].size() != 0 && credit_return[p][o][0] <= cycle) begin
          void'(credit_return[p][o].pop_front());
          credit[p][o]++;
        end
      end
    end
  endtask

  function automatic bit [NUM_PORTS-1:0] random_ports(bit multicast);
    bit [NUM_PORTS-1:0] ports;
    if (!multicast) return port_bit($urandom_range(NUM_PORTS - 1, 0));
    do ports = NUM_PORTS'($urandom); while (ports == 0);
    return ports;
  endfunction

  task automatic generate_traffic();
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int v = 0; v < NUM_VC; v++) begin
        if (!traffic_vcs[v] || vc_queue[i][v].size() >= queue_max) continue;
        if ($urandom_range(999, 0) >= load_permille) continue;
        if (v % NUM_VCC == VCC_RSP) begin
          if ($urandom_range(99, 0) < line_pct) push_line(i, v, random_ports(0), bubble_max);
          else push_single(i, v, random_ports(0));
        end else begin
          push_single(i, v, random_ports($urandom_range(99, 0) < multicast_pct));
        end
      end
    end
  endtask

  // environment clock: sample before the rising edge, take the grants on it
  always @(negedge clk) begin
    s_valid = rst_n;
    s_in_gnt = al_in_gnt_s2;
    s_in_vc = al_in_vc_s2;
    s_in_ports = al_in_ports_s2;
    s_out_gnt = al_out_gnt_s2;
    s_out_in = al_out_in_s2;
    s_out_vc = al_out_vc_s2;
    s_busy = al_busy;
    s_head = front_head & front_valid;
    s_tail = front_tail & front_valid;
    s_cr_in_gnt = cr_in_gnt_s2;
    s_cr_out_gnt = cr_out_gnt_s2;
  end

  always @(posedge clk) begin
    cycle++;
    if (s_valid && rst_n) begin
      apply_grants();
      return_credits();
      if (traffic_on) generate_traffic();
    end
    #1 drive();
  end

  // one clock, returning once the new fronts are driven
  task automatic step();
    @(posedge clk);
    #2;
  endtask

  task automatic steps(int n);
    repeat (n) step();
  endtask

  // reset asserted between edges, released just after a rising edge
  task automatic apply_reset(int low_cycles);
    @(posedge clk);
    #3 rst_n = 1'b0;
    env_clear();
    drive();
    repeat (low_cycles) @(posedge clk);
    #2 rst_n = 1'b1;
  endtask

  task automatic drain();
    int n;
    traffic_on = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      credit_freeze[p] = 1'b0;
      for (int o = 0; o < NUM_VC; o++) credit_block[p][o] = 1'b0;
    end
    n = 0;
    while (n < DRAIN_MAX && !(queues_empty() && credits_full())) begin
      step();
      n++;
    end
    check(queues_empty(), "flits left after the drain");
    check(credits_full(), "credits not back after the drain");
    check(flits_pushed == flits_popped, $sformatf(
          "%0d flits pushed, %0d popped", flits_pushed, flits_popped));
    check(!al_busy, "output VC still held after the drain");
  endtask

  function automatic void expect_out(int p, int i, int ovc);
    check(s_out_gnt[p] && out_in(p) == i && out_vc(p) == ovc, $sformatf(
          "cycle %0d output %0d: grant %b input %0d vc %0d, expected input %0d vc %0d",
          cycle,
          p,
          s_out_gnt[p],
          out_in(
              p
          ),
          out_vc(
              p
          ),
          i,
          ovc
          ));
  endfunction

  function automatic void expect_in(int i, int v, bit [NUM_PORTS-1:0] ports);
    check(s_in_gnt[i] && s_in_vc[i*VC_W+:VC_W] == v && in_ports(i) == ports, $sformatf(
          "cycle %0d input %0d: grant %b vc %0d ports %b, expected vc %0d ports %b",
          cycle,
          i,
          s_in_gnt[i],
          s_in_vc[i*VC_W+:VC_W],
          in_ports(
              i
          ),
          v,
          ports
          ));
  endfunction

  function automatic void expect_idle();
    check(s_out_gnt == 0 && s_in_gnt == 0, $sformatf("cycle %0d: unexpected grant", cycle));
  endfunction

  // tests
  task automatic test_idle();
    begin_test("idle after reset");
    apply_reset(3);
    drive();
    for (int n = 0; n < 20; n++) begin
      step();
      expect_idle();
      check(!s_busy, "busy without traffic");
    end
    end_test();
  endtask

  task automatic test_unicast();
    begin_test("unicast output VCs");
    apply_reset(2);
    push_single(PORT_W_, 0, port_bit(PORT_E));
    push_single(PORT_L, 1, port_bit(PORT_U));
    push_single(PORT_U, 5, port_bit(PORT_L));
    push_single(PORT_E, 6, port_bit(PORT_W_));
    push_single(PORT_D, 7, port_bit(PORT_N));
    push_single(PORT_N, 2, port_bit(PORT_D));
    drive();
    step();
    expect_out(PORT_E, PORT_W_, 0);
    expect_out(PORT_U, PORT_L, 5);
    expect_out(PORT_L, PORT_U, 1);
    expect_out(PORT_W_, PORT_E, 6);
    expect_out(PORT_N, PORT_D, 7);
    expect_out(PORT_D, PORT_N, 6);
    check(!s_out_gnt[PORT_S], "output S granted");
    step();
    expect_idle();
    end_test();
  endtask

  task automatic test_fanout();
    bit [NUM_PORTS-1:0] res;
    begin_test("fan-out multicast");
    apply_reset(2);
    res = port_bit(PORT_L) | port_bit(PORT_E) | port_bit(PORT_W_) | port_bit(PORT_U) |
        port_bit(PORT_D);
    push_single(PORT_N, 1, res);
    drive();
    step();
    expect_in(PORT_N, 1, res);
    expect_out(PORT_L, PORT_N, 1);
    expect_out(PORT_E, PORT_N, 1);
    expect_out(PORT_W_, PORT_N, 1);
    expect_out(PORT_U, PORT_N, 5);
    expect_out(PORT_D, PORT_N, 5);
    step();
    expect_idle();

    // two multicasts share E and N, pointers at zero after reset
    apply_reset(2);
    push_single(PORT_L, 1, port_bit(PORT_E) | port_bit(PORT_N));
    push_single(PORT_S, 1, port_bit(PORT_E) | port_bit(PORT_N) | port_bit(PORT_L));
    drive();
    step();
    expect_in(PORT_L, 1, port_bit(PORT_E) | port_bit(PORT_N));
    expect_in(PORT_S, 1, port_bit(PORT_L));
    step();
    expect_in(PORT_S, 1, port_bit(PORT_E) | port_bit(PORT_N));
    check(s_in_gnt == port_bit(PORT_S), "only input S expected");
    step();
    expect_idle();
    check(queues_empty(), "multicast flits left");
    end_test();
  endtask

  task automatic test_blocked_branch();
    bit [NUM_PORTS-1:0] res;
    begin_test("blocked branch");
    apply_reset(2);
    for (int o = 0; o < NUM_VC; o++) credit_block[PORT_N][o] = 1'b1;
    res = port_bit(PORT_E) | port_bit(PORT_N) | port_bit(PORT_S);
    push_single(PORT_E, 2, res);
    for (int k = 0; k < 4; k++) push_single(PORT_E, 0, port_bit(PORT_W_));
    push_single(PORT_U, 6, port_bit(PORT_N));
    drive();

    // VC 0 first, then the multicast takes E and S but not N
    step();
    expect_in(PORT_E, 0, port_bit(PORT_W_));
    step();
    expect_in(PORT_E, 2, port_bit(PORT_E) | port_bit(PORT_S));
    for (int k = 0; k < 3; k++) begin
      step();
      expect_in(PORT_E, 0, port_bit(PORT_W_));
    end
    for (int k = 0; k < 10; k++) begin
      step();
      expect_idle();
    end
    check(vc_queue[PORT_E][2].size() == 1 && vc_queue[PORT_E][2][0].res == port_bit(PORT_N),
          "blocked residual not left at N");

    // N opens: input E wins first, then input U
    for (int o = 0; o < NUM_VC; o++) credit_block[PORT_N][o] = 1'b0;
    drive();
    step();
    expect_out(PORT_N, PORT_E, 2);
    step();
    expect_out(PORT_N, PORT_U, 6);
    step();
    expect_idle();
    check(queues_empty(), "flits left");
    end_test();
  endtask

  // a line response holds its output VC against other responses
  task automatic test_rsp_hold();
    int owner_in;
    int owner_vc;
    int first_tail;
    int single_seen;
    int other_set_seen;
    begin_test("line response holds its output VC");
    apply_reset(2);
    push_line(PORT_E, 3, port_bit(PORT_W_), 3);
    push_line(PORT_N, 3, port_bit(PORT_W_), 2, 1);
    push_flit(PORT_S, 3, 1'b1, 1'b1, port_bit(PORT_W_), cycle + 1);
    push_flit(PORT_S, 7, 1'b1, 1'b1, port_bit(PORT_W_), cycle + 1);
    next_packet += 2;
    drive();
    owner_in = -1;
    owner_vc = -1;
    first_tail = -1;
    single_seen = -1;
    other_set_seen = -1;
    for (int n = 0; n < 60; n++) begin
      int i;
      int v;
      step();
      if (!s_out_gnt[PORT_W_]) continue;
      i = out_in(PORT_W_);
      v = s_in_vc[i*VC_W+:VC_W];
      if (out_vc(PORT_W_) == 7) begin
        if (other_set_seen < 0) other_set_seen = n;
        continue;
      end
      if (owner_in >= 0) begin
        check(i == owner_in && v == owner_vc, $sformatf(
              "input %0d vc %0d took W vc 3 owned by input %0d vc %0d", i, v, owner_in, owner_vc));
      end
      if (s_head[i*NUM_VC+v] && !s_tail[i*NUM_VC+v]) begin
        owner_in = i;
        owner_vc = v;
      end
      if (s_tail[i*NUM_VC+v]) begin
        owner_in = -1;
        owner_vc = -1;
        if (first_tail < 0) first_tail = n;
      end
      if (i == PORT_S) single_seen = n;
    end

    // input E owns from cycle 0, the other set goes at once
    check(first_tail > 0, "no line response finished");
    check(other_set_seen >= 0 && other_set_seen <= 2, "W vc 7 waited behind W vc 3");
    check(single_seen > first_tail, "single response went before the line tail");
    check(queues_empty(), "flits left");
    check(!s_busy, "busy after the last tail");
    end_test();
  endtask

  task automatic test_busy_window();
    begin_test("busy from head to tail");
    apply_reset(2);
    push_line(PORT_L, 3, port_bit(PORT_U), 0);
    drive();
    step();
    expect_out(PORT_U, PORT_L, 7);
    check(!s_busy, "busy before the head grant");
    for (int k = 0; k < LINE_LEN - 1; k++) begin
      step();
      expect_out(PORT_U, PORT_L, 7);
      check(s_busy, "not busy inside the packet");
    end
    step();
    expect_idle();
    check(!s_busy, "busy after the tail");
    end_test();
  endtask

  task automatic test_credit_exhaust();
    int count;
    begin_test("credit exhaustion");
    apply_reset(2);
    credit_freeze[PORT_N] = 1'b1;
    return_min = 1;
    return_max = 1;
    for (int k = 0; k < VC_DEPTH + 2; k++) push_single(PORT_L, 0, port_bit(PORT_N));
    for (int k = 0; k < VC_DEPTH_RSP + 2; k++) push_single(PORT_E, 3, port_bit(PORT_N));
    for (int k = 0; k < EJ_DEPTH_RSP + 2; k++) push_single(PORT_W_, 7, port_bit(PORT_L));
    drive();
    count = 0;
    for (int n = 0; n < 30; n++) begin
      step();
      if (s_out_gnt[PORT_N] && out_vc(PORT_N) == 0) count++;
    end
    check(count == VC_DEPTH, $sformatf("%0d REQ grants on a frozen output", count));
    check(credit[PORT_N][3] == 0, "RSP credits of N not used up");
    check(vc_queue[PORT_L][0].size() == 2 && vc_queue[PORT_E][3].size() == 2,
          "frozen output took more than its credits");
    check(vc_queue[PORT_W_][7].size() == 0, "Local output stalled");

    // another VC of the frozen output still has credits
    push_single(PORT_S, 4, port_bit(PORT_N));
    drive();
    step();
    expect_out(PORT_N, PORT_S, 4);
    credit_freeze[PORT_N] = 1'b0;
    steps(10);
    check(queues_empty(), "flits left after the credits returned");
    end_test();
  endtask

  task automatic test_fair_one_output();
    int expected;
    int count;
    begin_test("seven inputs to one output");
    apply_reset(2);
    credit_unlimited = 1'b1;
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int k = 0; k < 4 * NUM_PORTS; k++) push_single(i, i, port_bit(PORT_S));
    end
    drive();
    expected = 0;
    count = 0;
    while (!queues_empty() && count < 8 * NUM_PORTS * NUM_PORTS) begin
      step();
      count++;
      expect_out(PORT_S, expected, expected);
      expected = (expected + 1) % NUM_PORTS;
    end
    check(queues_empty(), "flits left");
    check(count == 4 * NUM_PORTS * NUM_PORTS, $sformatf(
          "%0d cycles for %0d flits", count, 4 * NUM_PORTS * NUM_PORTS));
    end_test();
  endtask

  task automatic test_fair_rotation();
    int order[$];
    int served[NUM_PORTS];
    begin_test("rotation from an arbitrary pointer");
    apply_reset(2);

    // scramble the pointers first
    traffic_on = 1'b1;
    load_permille = 150;
    multicast_pct = 50;
    line_pct = 0;
    bubble_max = 0;
    queue_max = 2;
    traffic_vcs = '1;
    return_min = 1;
    return_max = 3;
    steps(200 + $urandom_range(50, 0));
    drain();

    credit_unlimited = 1'b1;
    for (int i = 0; i < NUM_PORTS; i++) begin
      int v;
      v = $urandom_range(NUM_VC - 1, 0);
      if (v % NUM_VCC == VCC_RSP) v--;
      for (int k = 0; k < 3 * NUM_PORTS; k++) push_single(i, v, port_bit(PORT_D));
    end
    drive();
    for (int n = 0; n < 3 * NUM_PORTS * NUM_PORTS; n++) begin
      step();
      check(s_out_gnt[PORT_D], "output D idle while all inputs wait");
      if (s_out_gnt[PORT_D]) order.push_back(out_in(PORT_D));
    end
    for (int k = 0; k < order.size(); k++) begin
      if (k >= NUM_PORTS) begin
        check(order[k] == order[k-NUM_PORTS], $sformatf("grant %0d broke the rotation", k));
      end
    end
    for (int i = 0; i < NUM_PORTS; i++) served[i] = 0;
    for (int k = 0; k < NUM_PORTS && k < order.size(); k++) served[order[k]]++;
    for (int i = 0; i < NUM_PORTS; i++)
      check(served[i] == 1, $sformatf("input %0d served %0d times in the first round", i, served[i]
            ));
    end_test();
  endtask

  task automatic test_fair_vcs();
    begin_test("eight VCs of one input");
    apply_reset(2);
    credit_unlimited = 1'b1;
    for (int v = 0; v < NUM_VC; v++) begin
      for (int k = 0; k < 3; k++) push_single(PORT_N, v, port_bit(PORT_E));
    end
    drive();
    for (int n = 0; n < 3 * NUM_VC; n++) begin
      step();
      expect_in(PORT_N, n % NUM_VC, port_bit(PORT_E));
    end
    check(queues_empty(), "flits left");
    end_test();
  endtask

  task automatic test_port_enable();
    int full_hits;
    int corner_hits;
    begin_test("missing ports");
    apply_reset(2);
    credit_unlimited = 1'b1;
    for (int k = 0; k < 10; k++) begin
      push_single(PORT_W_, 0, port_bit(PORT_E));
      push_single(PORT_L, 1, port_bit(PORT_S) | port_bit(PORT_E));
      push_single(PORT_D, 2, port_bit(PORT_U));
      push_single(PORT_E, 4, port_bit(PORT_D));
    end
    drive();
    full_hits   = 0;
    corner_hits = 0;
    for (int n = 0; n < 40; n++) begin
      step();
      if ((s_in_gnt & ~PORT_EN_CORNER) != 0 || (s_out_gnt & ~PORT_EN_CORNER) != 0) full_hits++;
      if ((s_cr_in_gnt & ~PORT_EN_CORNER) != 0 || (s_cr_out_gnt & ~PORT_EN_CORNER) != 0) begin
        corner_hits++;
      end
    end
    check(full_hits > 0, "stimulus never used a missing port");
    check(corner_hits == 0, $sformatf("corner allocator used a missing port %0d times", corner_hits
          ));
    end_test();
  endtask

  task automatic test_reset_mid_traffic();
    int n;
    begin_test("reset in mid-traffic");
    apply_reset(2);
    traffic_on = 1'b1;
    load_permille = 120;
    multicast_pct = 30;
    line_pct = 80;
    bubble_max = 2;
    queue_max = 6;
    traffic_vcs = '1;
    return_min = 1;
    return_max = 4;
    n = 0;
    while (!(al_busy && n > 100) && n < 2000) begin
      step();
      n++;
    end
    check(al_busy, "no output VC held before the reset");

    // reset lands between edges while a packet holds its output VC
    #2 rst_n = 1'b0;
    #1 check(!al_busy, "reset did not clear the output VC owners");
    env_clear();
    push_single(PORT_D, 1, port_bit(PORT_E));
    push_single(PORT_E, 3, port_bit(PORT_L));
    drive();
    repeat (2) @(posedge clk);
    #2 rst_n = 1'b1;

    // first cycle after reset
    step();
    expect_out(PORT_E, PORT_D, 1);
    expect_out(PORT_L, PORT_E, 3);
    check(!s_busy, "busy after reset");
    traffic_on = 1'b1;
    steps(500);
    drain();
    end_test();
  endtask

  task automatic test_random(string name, int cycles, int load, int mcast, int lines, int bubbles,
                             int ret_lo, int ret_hi, bit [NUM_VC-1:0] vcs, bit unlimited,
                             bit disturb);
    begin_test(name);
    apply_reset(2);
    traffic_on = 1'b1;
    load_permille = load;
    multicast_pct = mcast;
    line_pct = lines;
    bubble_max = bubbles;
    queue_max = 8;
    traffic_vcs = vcs;
    return_min = ret_lo;
    return_max = ret_hi;
    credit_unlimited = unlimited;
    drive();
    for (int n = 0; n < cycles; n++) begin
      if (disturb && n % 50 == 0) begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          credit_freeze[p] = $urandom_range(3, 0) == 0;
          for (int o = 0; o < NUM_VC; o++) credit_block[p][o] = $urandom_range(7, 0) == 0;
        end
      end
      step();
    end
    drain();
    end_test();
  endtask

  initial begin
    int seed;
    rst_n = 1'b0;
    front_valid = '0;
    front_res = '0;
    front_head = '0;
    front_tail = '0;
    credit_ok = '0;
    port_count = NUM_PORTS;
    vc_count = NUM_VC;
    cycle = 0;
    next_packet = 0;
    env_errors = 0;
    passed = 0;
    failed = 0;
    env_clear();
    if ($value$plusargs("seed=%d", seed)) $display("seed %0d", seed);

    test_idle();
    test_unicast();
    test_fanout();
    test_blocked_branch();
    test_rsp_hold();
    test_busy_window();
    test_credit_exhaust();
    test_fair_one_output();
    test_fair_vcs();
    test_fair_rotation();
    test_port_enable();
    test_reset_mid_traffic();
    test_random("random light", 3000, 20, 30, 30, 2, 1, 4, '1, 1'b0, 1'b0);
    test_random("random heavy", 3000, 200, 50, 30, 1, 1, 6, '1, 1'b0, 1'b0);
    test_random("random responses", 3000, 150, 0, 70, 4, 2, 8, 8'b1000_1000, 1'b0, 1'b0);
    test_random("random credit stalls", 3000, 100, 40, 40, 2, 5, 30, '1, 1'b0, 1'b1);
    test_random("random persistent", 3000, 300, 60, 20, 0, 1, 1, '1, 1'b1, 1'b0);

    $display("longest clean wait %0d cycles (full), %0d (corner), bound %0d", u_monitor.max_wait,
             u_monitor_corner.max_wait, STARVE_MAX);
    $display("%0d cycles checked, %0d grants (full), %0d grants (corner)", u_monitor.cycles,
             u_monitor.grants, u_monitor_corner.grants);
    if (failed != 0) $fatal(1, "%0d passed, %0d failed", passed, failed);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
