module tb_input_unit_port #(
    parameter int PORT_ID = 1,
    parameter int RANDOM_CYCLES = 20000
) (
    input  logic clk,
    output logic done,
    output int   passed,
    output int   failed
);

  /* verilator lint_off UNUSEDPARAM */
  `include "bn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  typedef struct packed {
    logic [FLIT_W-1:0] flit;
    logic [NUM_PORTS-1:0] la;
    logic epoch;
    logic tail;
    logic head;
  } entry_t;

  localparam int MAX_SHOWN = 20;
  localparam int DRAIN_LIMIT = 2000;
  localparam int LINE_BODY = LINE_FLITS;

  // port configuration from the buffer rules
  function automatic bit vc_built(input int vc);
    if (PORT_ID == int'(PORT_L)) return vc < NUM_VCC;
    if (PORT_ID == int'(PORT_U) || PORT_ID == int'(PORT_D)) return vc >= NUM_VCC;
    return 1'b1;
  endfunction

  function automatic int vc_depth(input int vc);
    return (vc % NUM_VCC == int'(VCC_RSP)) ? VC_DEPTH_RSP : VC_DEPTH;
  endfunction

  function automatic bit vc_is_rsp(input int vc);
    return vc % NUM_VCC == int'(VCC_RSP);
  endfunction

  function automatic int pick_built_vc(input int vcc);
    if (vc_built(vcc) && vc_built(vcc + NUM_VCC)) return vcc + NUM_VCC * $urandom_range(1);
    if (vc_built(vcc)) return vcc;
    return vcc + NUM_VCC;
  endfunction

  function automatic logic [FLIT_W-1:0] random_flit();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  function automatic logic [NUM_PORTS-1:0] random_ports();
    logic [NUM_PORTS-1:0] ports;
    ports = NUM_PORTS'($urandom);
    if (ports == '0) ports[$urandom_range(NUM_PORTS-1)] = 1'b1;
    return ports;
  endfunction

  // design under test
  logic rst_n;
  logic rc_link_en = 1'b0;
  logic li_valid_lk = 1'b0;
  logic [VC_W-1:0] li_vc_lk = '0;
  logic li_head_lk = 1'b0;
  logic li_tail_lk = 1'b0;
  logic li_epoch_lk = 1'b0;
  logic [NUM_PORTS-1:0] li_la_lk = '0;
  logic [FLIT_W-1:0] li_flit_lk = '0;
  logic [NUM_VC-1:0] iu_credit;
  logic [NUM_VC-1:0] iu_front_valid_s2;
  logic [NUM_VC*NUM_PORTS-1:0] iu_front_res_s2;
  logic [NUM_VC-1:0] iu_front_head_s2;
  logic [NUM_VC-1:0] iu_front_tail_s2;
  logic al_in_gnt_s2 = 1'b0;
  logic [VC_W-1:0] al_in_vc_s2 = '0;
  logic [NUM_PORTS-1:0] al_in_ports_s2 = '0;
  logic iu_st_valid_s3;
  logic [VC_W-1:0] iu_st_vc_s3;
  logic iu_st_head_s3;
  logic iu_st_tail_s3;
  logic iu_st_epoch_s3;
  logic [FLIT_W-1:0] iu_st_flit_s3;
  logic iu_busy;

  bn_input_unit #(
      .PORT_ID(PORT_ID)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .rc_link_en(rc_link_en),
      .li_valid_lk(li_valid_lk),
      .li_vc_lk(li_vc_lk),
      .li_head_lk(li_head_lk),
      .li_tail_lk(li_tail_lk),
      .li_epoch_lk(li_epoch_lk),
      .li_la_lk(li_la_lk),
      .li_flit_lk(li_flit_lk),
      .iu_credit(iu_credit),
      .iu_front_valid_s2(iu_front_valid_s2),
      .iu_front_res_s2(iu_front_res_s2),
      .iu_front_head_s2(iu_front_head_s2),
      .iu_front_tail_s2(iu_front_tail_s2),
      .al_in_gnt_s2(al_in_gnt_s2),
      .al_in_vc_s2(al_in_vc_s2),
      .al_in_ports_s2(al_in_ports_s2),
      .iu_st_valid_s3(iu_st_valid_s3),
      .iu_st_vc_s3(iu_st_vc_s3),
      .iu_st_head_s3(iu_st_head_s3),
      .iu_st_tail_s3(iu_st_tail_s3),
      .iu_st_epoch_s3(iu_st_epoch_s3),
      .iu_st_flit_s3(iu_st_flit_s3),
      .iu_busy(iu_busy)
  );

  // results
  initial begin
    done   = 1'b0;
    passed = 0;
    failed = 0;
  end

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= MAX_SHOWN) $display("FAIL port %0d at %0t: %s", PORT_ID, $time, what);
    end
  endfunction

  // stimulus commands, written between clock edges and applied at the falling edge
  bit cmd_link_en = 1'b1;
  bit cmd_garbage = 1'b1;
  int cmd_send_percent = 100;
  int cmd_grant_percent = 0;
  bit cmd_manual = 1'b0;
  logic [VC_W-1:0] cmd_manual_vc = '0;
  logic [NUM_PORTS-1:0] cmd_manual_ports = '0;
  entry_t send_q[NUM_VC][$];

  // upstream view of the link
  int link_credit[NUM_VC];
  int sent_count[NUM_VC];
  int credit_count[NUM_VC];

  // reference model of the input unit
  entry_t model_q[NUM_VC][$];
  logic [NUM_PORTS-1:0] model_held[NUM_VC];
  logic [NUM_PORTS-1:0] model_cleared[NUM_VC];
  logic model_in_valid;
  logic [VC_W-1:0] model_in_vc;
  entry_t model_in;
  logic model_st_valid;
  logic [VC_W-1:0] model_st_vc;
  entry_t model_st;
  logic [NUM_VC-1:0] model_credit;

  function automatic logic [NUM_PORTS-1:0] model_res(input int vc);
    return model_q[vc][0].la & ~model_cleared[vc];
  endfunction

  function automatic bit model_empty();
    for (int vc = 0; vc < NUM_VC; vc++) if (model_q[vc].size() != 0) return 1'b0;
    return !model_in_valid && !model_st_valid;
  endfunction

  task automatic model_reset();
    for (int vc = 0; vc < NUM_VC; vc++) begin
      model_q[vc].delete();
      model_held[vc] = '0;
      model_cleared[vc] = '0;
    end
    model_in_valid = 1'b0;
    model_in_vc = '0;
    model_in = '0;
    model_st_valid = 1'b0;
    model_st_vc = '0;
    model_st = '0;
    model_credit = '0;
  endtask

  task automatic model_step();
    bit popped;
    entry_t entry;
    int vc;

    // allocation grant
    popped = 1'b0;
    model_credit = '0;
    model_st_valid = al_in_gnt_s2;
    if (al_in_gnt_s2) begin
      vc = int'(al_in_vc_s2);
      if (model_q[vc].size() == 0) begin
        check(1'b0, $sformatf("testbench granted empty VC %0d", vc));
      end else begin
        model_st = model_q[vc][0];
        model_st_vc = al_in_vc_s2;
        if ((model_res(vc) & ~al_in_ports_s2) == '0) begin
          void'(model_q[vc].pop_front());
          model_cleared[vc] = '0;
          model_credit[vc] = 1'b1;
          popped = 1'b1;
        end else begin
          model_cleared[vc] = model_cleared[vc] | al_in_ports_s2;
        end
      end
    end

    // buffer write
    if (model_in_valid) begin
      vc = int'(model_in_vc);
      entry = model_in;
      if (!vc_built(vc)) begin
        check(1'b0, $sformatf("testbench sent on VC %0d, which has no buffer", vc));
      end else begin
        if (entry.head) model_held[vc] = entry.la;
        else entry.la = model_held[vc];
        check(model_q[vc].size() + int'(popped && int'(al_in_vc_s2) == vc) < vc_depth(vc),
              $sformatf("testbench overran VC %0d", vc));
        model_q[vc].push_back(entry);
      end
    end

    // input register
    model_in_valid = li_valid_lk && rc_link_en;
    if (model_in_valid) begin
      model_in_vc = li_vc_lk;
      model_in = '{
          flit: li_flit_lk,
          la: li_la_lk,
          epoch: li_epoch_lk,
          tail: li_tail_lk,
          head: li_head_lk
      };
    end
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) model_reset();
    else model_step();
  end

  // compare the outputs with the model
  task automatic compare();
    bit ok;
    bit any_valid;
    string what;

    ok = 1'b1;
    what = "";
    any_valid = 1'b0;
    for (int vc = 0; vc < NUM_VC; vc++) begin
      logic [NUM_PORTS-1:0] res;
      res = iu_front_res_s2[vc*NUM_PORTS+:NUM_PORTS];
      if (model_q[vc].size() != 0) begin
        any_valid = 1'b1;
        if (!iu_front_valid_s2[vc] || res != model_res(
                vc
            ) || iu_front_head_s2[vc] != model_q[vc][0].head ||
                iu_front_tail_s2[vc] != model_q[vc][0].tail) begin
          ok = 1'b0;
          what = $sformatf(
              "%s VC %0d front %b res %b head %b tail %b, expected res %b head %b tail %b;",
              what,
              vc,
              iu_front_valid_s2[vc],
              res,
              iu_front_head_s2[vc],
              iu_front_tail_s2[vc],
              model_res(
                  vc
              ),
              model_q[vc][0].head,
              model_q[vc][0].tail
          );
        end
      end else if (iu_front_valid_s2[vc]) begin
        ok   = 1'b0;
        what = $sformatf("%s VC %0d front valid, expected empty;", what, vc);
      end
      if (!vc_built(vc) && (res != '0 || iu_front_head_s2[vc] || iu_front_tail_s2[vc])) begin
        ok   = 1'b0;
        what = $sformatf("%s VC %0d has no buffer but drives its front;", what, vc);
      end
    end
    check(ok, $sformatf("front:%s", what));

    check(iu_credit == model_credit, $sformatf("credit %b, expected %b", iu_credit, model_credit));

    if (model_st_valid) begin
      check(
          iu_st_valid_s3 && iu_st_vc_s3 == model_st_vc && iu_st_head_s3 == model_st.head &&
            iu_st_tail_s3 == model_st.tail && iu_st_epoch_s3 == model_st.epoch &&
            iu_st_flit_s3 == model_st.flit,
          $sformatf(
          "traversal register valid %b vc %0d head %b tail %b epoch %b flit %h, expected vc %0d head %b tail %b epoch %b flit %h",
          iu_st_valid_s3,
          iu_st_vc_s3,
          iu_st_head_s3,
          iu_st_tail_s3,
          iu_st_epoch_s3,
          iu_st_flit_s3,
          model_st_vc,
          model_st.head,
          model_st.tail,
          model_st.epoch,
          model_st.flit
          ));
    end else begin
      check(!iu_st_valid_s3, "traversal register valid without a grant");
    end

    check(iu_busy == (any_valid || model_in_valid || model_st_valid), $sformatf(
          "busy %b, expected %b", iu_busy, any_valid || model_in_valid || model_st_valid));
  endtask

  // link and allocator drivers
  task automatic drive_link();
    int candidates[$];
    int vc;
    entry_t entry;

    li_valid_lk = 1'b0;
    li_vc_lk = VC_W'($urandom);
    li_head_lk = 1'($urandom);
    li_tail_lk = 1'($urandom);
    li_epoch_lk = 1'($urandom);
    li_la_lk = NUM_PORTS'($urandom);
    li_flit_lk = random_flit();
    rc_link_en = cmd_link_en;

    if (!cmd_link_en) begin
      li_valid_lk = cmd_garbage && $urandom_range(1) == 1;
      return;
    end

    for (int index = 0; index < NUM_VC; index++) begin
      if (send_q[index].size() != 0 && link_credit[index] > 0) candidates.push_back(index);
    end
    if (candidates.size() == 0 || $urandom_range(99) >= cmd_send_percent) return;

    vc = candidates[$urandom_range(candidates.size()-1)];
    entry = send_q[vc].pop_front();
    link_credit[vc]--;
    sent_count[vc]++;
    li_valid_lk = 1'b1;
    li_vc_lk = VC_W'(vc);
    li_head_lk = entry.head;
    li_tail_lk = entry.tail;
    li_epoch_lk = entry.epoch;
    li_la_lk = entry.la;
    li_flit_lk = entry.flit;
  endtask

  task automatic drive_alloc();
    int candidates[$];
    int vc;
    logic [NUM_PORTS-1:0] ports;

    al_in_gnt_s2 = 1'b0;
    al_in_vc_s2 = VC_W'($urandom);
    al_in_ports_s2 = NUM_PORTS'($urandom);

    if (cmd_manual) begin
      cmd_manual = 1'b0;
      al_in_gnt_s2 = 1'b1;
      al_in_vc_s2 = cmd_manual_vc;
      al_in_ports_s2 = cmd_manual_ports;
      return;
    end

    if ($urandom_range(99) >= cmd_grant_percent) return;
    for (int index = 0; index < NUM_VC; index++) begin
      if (model_q[index].size() != 0) candidates.push_back(index);
    end
    if (candidates.size() == 0) return;

    vc = candidates[$urandom_range(candidates.size()-1)];
    ports = model_res(vc) & NUM_PORTS'($urandom);
    if (ports == '0) ports = model_res(vc);
    al_in_gnt_s2 = 1'b1;
    al_in_vc_s2 = VC_W'(vc);
    al_in_ports_s2 = ports;
  endtask

  always @(negedge clk) begin
    if (rst_n) begin
      compare();
      for (int vc = 0; vc < NUM_VC; vc++) begin
        if (iu_credit[vc]) begin
          link_credit[vc]++;
          credit_count[vc]++;
        end
      end
      drive_link();
      drive_alloc();
    end else begin
      for (int vc = 0; vc < NUM_VC; vc++) begin
        link_credit[vc]  = vc_depth(vc);
        sent_count[vc]   = 0;
        credit_count[vc] = 0;
      end
      li_valid_lk  = 1'b0;
      al_in_gnt_s2 = 1'b0;
      rc_link_en   = cmd_link_en;
    end
  end

  // helpers act just after a rising edge
  task automatic step(input int cycles = 1);
    repeat (cycles) @(posedge clk);
    #1;
  endtask

  task automatic apply_reset(input int cycles);
    rst_n = 1'b0;
    for (int vc = 0; vc < NUM_VC; vc++) send_q[vc].delete();
    cmd_manual = 1'b0;
    step(cycles);
    rst_n = 1'b1;
  endtask

  task automatic queue_packet(input int vc, input bit line, input logic [NUM_PORTS-1:0] la);
    entry_t entry;
    bit epoch;

    epoch = 1'($urandom);
    entry = '{flit: random_flit(), la: la, epoch: epoch, tail: !line, head: 1'b1};
    send_q[vc].push_back(entry);
    if (line) begin
      for (int beat = 1; beat <= LINE_BODY; beat++) begin
        // body flits carry a stray port set that the buffer must replace
        entry = '{
            flit: random_flit(),
            la: NUM_PORTS'($urandom),
            epoch: epoch,
            tail: beat == LINE_BODY,
            head: 1'b0
        };
        send_q[vc].push_back(entry);
      end
    end
  endtask

  task automatic grant(input int vc, input logic [NUM_PORTS-1:0] ports);
    cmd_manual_vc = VC_W'(vc);
    cmd_manual_ports = ports;
    cmd_manual = 1'b1;
  endtask

  function automatic bit sends_pending();
    for (int vc = 0; vc < NUM_VC; vc++) if (send_q[vc].size() != 0) return 1'b1;
    return 1'b0;
  endfunction

  task automatic drain(input string name);
    int cycles;

    cmd_link_en = 1'b1;
    cmd_send_percent = 100;
    cmd_grant_percent = 100;
    cycles = 0;
    while ((sends_pending() || !model_empty() || iu_credit != '0) && cycles < DRAIN_LIMIT) begin
      step();
      cycles++;
    end
    step(2);
    check(cycles < DRAIN_LIMIT, $sformatf("%s: no drain within %0d cycles", name, DRAIN_LIMIT));
    check(!iu_busy && iu_front_valid_s2 == '0, $sformatf("%s: unit busy after drain", name));
    for (int vc = 0; vc < NUM_VC; vc++) begin
      if (vc_built(vc)) begin
        check(link_credit[vc] == vc_depth(vc) && sent_count[vc] == credit_count[vc], $sformatf(
              "%s: VC %0d credits %0d of %0d, %0d sent, %0d returned",
              name,
              vc,
              link_credit[vc],
              vc_depth(
                  vc
              ),
              sent_count[vc],
              credit_count[vc]
              ));
      end
    end
    cmd_grant_percent = 0;
  endtask

  // zero-load timing of one flit
  task automatic test_zero_load();
    int vc;
    logic [NUM_PORTS-1:0] la;

    cmd_grant_percent = 0;
    vc = pick_built_vc(int'(VCC_REQ));
    la = random_ports();
    queue_packet(vc, 1'b0, la);

    // on the link at the falling edge, in the input register at the next rising edge
    @(negedge clk);
    @(negedge clk);
    #1;
    check(iu_busy && !iu_front_valid_s2[vc], "zero load: flit should sit in the input register");
    grant(vc, la);

    // written at the next edge, granted at the one after
    @(negedge clk);
    #1;
    check(iu_front_valid_s2[vc] && iu_front_res_s2[vc*NUM_PORTS+:NUM_PORTS] == la,
          "zero load: front not valid one cycle after the input register");
    @(negedge clk);
    #1;
    check(iu_st_valid_s3 && iu_credit[vc] && !iu_front_valid_s2[vc],
          "zero load: grant did not load traversal, pop and credit");
    @(negedge clk);
    #1;
    check(!iu_st_valid_s3 && iu_credit == '0 && !iu_busy,
          "zero load: credit or traversal longer than one cycle");
    step();
  endtask

  // residual cleared by partial grants, pop on the last
  task automatic test_residual();
    int vc;
    logic [NUM_PORTS-1:0] la;
    logic [NUM_PORTS-1:0] first;

    vc = pick_built_vc(int'(VCC_SNP1));
    la = (NUM_PORTS'(1) << PORT_E) | (NUM_PORTS'(1) << PORT_N) | (NUM_PORTS'(1) << PORT_U);
    first = NUM_PORTS'(1) << PORT_N;
    queue_packet(vc, 1'b0, la);
    while (!iu_front_valid_s2[vc]) step();

    grant(vc, first);
    step();
    check(
        iu_front_valid_s2[vc] && iu_front_res_s2[vc*NUM_PORTS+:NUM_PORTS] == (la & ~first) && iu_credit == '0,
        "residual: partial grant should clear its port and keep the flit");
    grant(vc, la & ~first);
    step();
    check(!iu_front_valid_s2[vc] && iu_credit[vc],
          "residual: last grant should pop and return a credit");
    step(2);
  endtask

  // a multicast blocked on one branch keeps its residual while another queues behind it
  task automatic test_blocked_branch();
    int vc;
    logic [NUM_PORTS-1:0] first_la;
    logic [NUM_PORTS-1:0] second_la;

    vc = pick_built_vc(int'(VCC_SNP2));
    first_la = (NUM_PORTS'(1) << PORT_E) | (NUM_PORTS'(1) << PORT_N);
    second_la = NUM_PORTS'(1) << PORT_W_;
    queue_packet(vc, 1'b0, first_la);
    queue_packet(vc, 1'b0, second_la);
    step(6);

    grant(vc, NUM_PORTS'(1) << PORT_E);
    step();
    check(
        iu_front_valid_s2[vc] && iu_front_res_s2[vc*NUM_PORTS+:NUM_PORTS] == (NUM_PORTS'(1) << PORT_N),
        "blocked branch: residual of the first snoop was disturbed by the second");
    grant(vc, NUM_PORTS'(1) << PORT_N);
    step();
    check(iu_front_valid_s2[vc] && iu_front_res_s2[vc*NUM_PORTS+:NUM_PORTS] == second_la,
          "blocked branch: second snoop should reach the front with its own port set");
    grant(vc, second_la);
    step(3);
    check(!iu_busy, "blocked branch: unit should be idle");
  endtask

  // two line responses queued in one VC
  task automatic test_line_packets();
    int vc;
    logic [NUM_PORTS-1:0] la[2];
    int packet;
    int beats;

    vc = pick_built_vc(int'(VCC_RSP));
    la[0] = random_ports();
    la[1] = random_ports();
    queue_packet(vc, 1'b1, la[0]);
    queue_packet(vc, 1'b1, la[1]);
    step(2 * (LINE_BODY + 1) + 2);

    packet = 0;
    beats  = 0;
    while (packet < 2 && beats < 12 * (LINE_BODY + 1)) begin
      beats++;
      if (!iu_front_valid_s2[vc]) begin
        step();
        continue;
      end
      check(iu_front_res_s2[vc*NUM_PORTS+:NUM_PORTS] == la[packet], $sformatf(
            "line packet %0d: flit with port set %b, expected its head's %b",
            packet,
            iu_front_res_s2[vc*NUM_PORTS+:NUM_PORTS],
            la[packet]
            ));
      if (iu_front_tail_s2[vc]) packet++;
      grant(vc, iu_front_res_s2[vc*NUM_PORTS+:NUM_PORTS]);
      step();
    end
    check(packet == 2, "line packets: both tails should have left");
    step(2);
  endtask

  // a disabled link drops whatever arrives
  task automatic test_link_disabled();
    int vc;
    bit quiet;

    cmd_link_en = 1'b0;
    cmd_garbage = 1'b1;
    quiet = 1'b1;
    repeat (30) begin
      step();
      quiet &= !iu_busy && iu_front_valid_s2 == '0;
    end
    check(quiet, "link disabled: a flit was taken");

    // a queued flit waits for the link and then enters
    vc = pick_built_vc(int'(VCC_REQ));
    queue_packet(vc, 1'b0, random_ports());
    step(5);
    check(!iu_busy && send_q[vc].size() == 1, "link disabled: queued flit should not have entered");
    cmd_link_en = 1'b1;
    step(4);
    check(iu_front_valid_s2[vc], "link enabled: queued flit should be in its buffer");
    drain("link disabled");
  endtask

  // every buffer filled to its depth by the credits
  task automatic test_fill();
    bit ok;

    cmd_grant_percent = 0;
    for (int vc = 0; vc < NUM_VC; vc++) begin
      if (!vc_built(vc)) continue;
      for (int index = 0; index < vc_depth(vc) + 2; index++) queue_packet(vc, 1'b0, random_ports());
    end
    step(8 * VC_DEPTH_RSP + 4);
    ok = 1'b1;
    for (int vc = 0; vc < NUM_VC; vc++) begin
      if (!vc_built(vc)) continue;
      ok &= iu_front_valid_s2[vc] && send_q[vc].size() == 2 && link_credit[vc] == 0;
    end
    check(ok, "fill: every buffer should hold its depth and stop the link");
    drain("fill");
  endtask

  // a flit in the first cycle after reset
  task automatic test_reset_first_cycle();
    int vc;

    vc = pick_built_vc(int'(VCC_SNP1));
    rst_n = 1'b0;
    step(2);
    queue_packet(vc, 1'b0, random_ports());
    rst_n = 1'b1;
    step(3);
    check(iu_front_valid_s2[vc], "reset: flit sent in the first cycle after reset was lost");
    drain("reset first cycle");
  endtask

  // random traffic with partial grants, link gaps and one reset
  task automatic test_random();
    int reset_cycle;

    reset_cycle = RANDOM_CYCLES / 2 + $urandom_range(RANDOM_CYCLES / 4);
    for (int cycle = 0; cycle < RANDOM_CYCLES; cycle++) begin
      if (cycle % 1000 == 0) begin
        cmd_grant_percent = 10 + $urandom_range(90);
        cmd_send_percent  = 20 + $urandom_range(80);
      end
      if ($urandom_range(199) == 0) cmd_link_en = !cmd_link_en;
      if (!cmd_link_en && $urandom_range(9) == 0) cmd_link_en = 1'b1;

      for (int vc = 0; vc < NUM_VC; vc++) begin
        if (vc_built(vc) && send_q[vc].size() < 2 * VC_DEPTH && $urandom_range(3) == 0) begin
          queue_packet(vc, vc_is_rsp(vc) && $urandom_range(1) == 1, random_ports());
        end
      end

      if (cycle == reset_cycle) apply_reset(1 + $urandom_range(3));
      else step();
    end
    drain("random");
  endtask

  initial begin
    rst_n = 1'b0;
    step(3);
    rst_n = 1'b1;
    step(2);

    test_zero_load();
    test_residual();
    test_blocked_branch();
    test_line_packets();
    test_link_disabled();
    test_fill();
    test_reset_first_cycle();
    test_random();

    done = 1'b1;
  end

endmodule
