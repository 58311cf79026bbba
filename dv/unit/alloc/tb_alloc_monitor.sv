module tb_alloc_monitor
  import tb_alloc_pkg::*;
#(
    parameter string NAME = "alloc",
    parameter logic [NUM_PORTS-1:0] PORT_EN = '1
) (
    input logic clk,
    input logic rst_n,
    input logic [NUM_REQ-1:0] front_valid,
    input logic [NUM_REQ*NUM_PORTS-1:0] front_res,
    input logic [NUM_REQ-1:0] front_head,
    input logic [NUM_REQ-1:0] front_tail,
    input logic [NUM_REQ-1:0] credit_ok,
    input logic [NUM_PORTS-1:0] in_gnt,
    input logic [NUM_PORTS*VC_W-1:0] in_vc,
    input logic [NUM_PORTS*NUM_PORTS-1:0] in_ports,
    input logic [NUM_PORTS-1:0] out_gnt,
    input logic [NUM_PORTS*PORT_W-1:0] out_in,
    input logic [NUM_PORTS*VC_W-1:0] out_vc,
    input logic busy,
    input logic [NUM_PORTS-1:0] exp_in_gnt,
    input logic [NUM_PORTS*VC_W-1:0] exp_in_vc,
    input logic [NUM_PORTS*NUM_PORTS-1:0] exp_in_ports,
    input logic [NUM_PORTS-1:0] exp_out_gnt,
    input logic [NUM_PORTS*PORT_W-1:0] exp_out_in,
    input logic [NUM_PORTS*VC_W-1:0] exp_out_vc,
    input logic exp_busy
);

  localparam int MAX_REPORTS = 20;

  int errors;
  int checks;
  int cycles;
  int grants;
  int max_wait;

  // ownership seen from this allocator's own grants
  bit held[NUM_PORTS][NUM_VC];
  int owner_in[NUM_PORTS][NUM_VC];
  int owner_vc[NUM_PORTS][NUM_VC];

  // waiting port requests
  bit legal[NUM_PORTS][NUM_VC][NUM_PORTS];
  bit prev_legal[NUM_PORTS][NUM_VC][NUM_PORTS];
  bit prev_won[NUM_PORTS][NUM_VC][NUM_PORTS];
  int wait_cycles[NUM_PORTS][NUM_VC][NUM_PORTS];
  bit wait_clean[NUM_PORTS][NUM_VC][NUM_PORTS];
  bit have_prev;

  function automatic void fail(string what);
    errors++;
    if (errors <= MAX_REPORTS) $display("%0t %s: %s", $time, NAME, what);
  endfunction

  function automatic bit won(int i, int v, int p);
    return in_ports[i*NUM_PORTS+p] && in_vc[i*VC_W+:VC_W] == v;
  endfunction

  // exact grants against the reference model
  task automatic compare();
    checks++;
    if (in_gnt !== exp_in_gnt || in_ports !== exp_in_ports || out_gnt !== exp_out_gnt ||
        busy !== exp_busy) begin
      fail($sformatf(
           "grant in %b/%b ports %h/%h out %b/%b busy %b/%b",
           in_gnt,
           exp_in_gnt,
           in_ports,
           exp_in_ports,
           out_gnt,
           exp_out_gnt,
           busy,
           exp_busy
           ));
      return;
    end
    for (int i = 0; i < NUM_PORTS; i++) begin
      if (in_gnt[i] && in_vc[i*VC_W+:VC_W] !== exp_in_vc[i*VC_W+:VC_W]) begin
        fail($sformatf(
             "input %0d vc %0d, expected %0d", i, in_vc[i*VC_W+:VC_W], exp_in_vc[i*VC_W+:VC_W]));
      end
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (out_gnt[p] && (out_in[p*PORT_W+:PORT_W] !== exp_out_in[p*PORT_W+:PORT_W] ||
                         out_vc[p*VC_W+:VC_W] !== exp_out_vc[p*VC_W+:VC_W])) begin
        fail($sformatf(
             "output %0d input %0d vc %0d, expected input %0d vc %0d",
             p,
             out_in[p*PORT_W+:PORT_W],
             out_vc[p*VC_W+:VC_W],
             exp_out_in[p*PORT_W+:PORT_W],
             exp_out_vc[p*VC_W+:VC_W]
             ));
      end
    end
  endtask

  // grant rules, independent of the round-robin state
  task automatic legality();
    bit any_req;
    bit busy_seen;
    any_req = 1'b0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int v = 0; v < NUM_VC; v++) begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          int o;
          o = out_vc_of(v, p);
          legal[i][v][p] = PORT_EN[i] && PORT_EN[p] && front_valid[i*NUM_VC+v] &&
              front_res[(i*NUM_VC+v)*NUM_PORTS+p] && credit_ok[p*NUM_VC+o] &&
              (!held[p][o] || (owner_in[p][o] == i && owner_vc[p][o] == v));
          any_req |= legal[i][v][p];
        end
      end
    end

    for (int p = 0; p < NUM_PORTS; p++) begin
      int i;
      int v;
      if (!out_gnt[p]) continue;
      grants++;
      i = out_in[p*PORT_W+:PORT_W];
      if (i >= NUM_PORTS) begin
        fail($sformatf("output %0d names input %0d", p, i));
        continue;
      end
      v = in_vc[i*VC_W+:VC_W];
      if (!legal[i][v][p]) begin
        fail($sformatf("output %0d granted input %0d vc %0d without a legal request", p, i, v));
      end
      if (out_vc[p*VC_W+:VC_W] != out_vc_of(v, p)) begin
        fail($sformatf("output %0d vc %0d for input vc %0d", p, out_vc[p*VC_W+:VC_W], v));
      end
    end

    for (int i = 0; i < NUM_PORTS; i++) begin
      if (in_gnt[i] != |in_ports[i*NUM_PORTS+:NUM_PORTS]) begin
        fail($sformatf(
             "input %0d grant %b with ports %b", i, in_gnt[i], in_ports[i*NUM_PORTS+:NUM_PORTS]));
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (in_ports[i*NUM_PORTS+p] != (out_gnt[p] && out_in[p*PORT_W+:PORT_W] == i)) begin
          fail($sformatf("input %0d and output %0d disagree", i, p));
        end
      end
    end

    // a separable allocator grants something whenever anything is requested
    if (any_req && out_gnt == '0) fail("requests present but nothing granted");

    busy_seen = 1'b0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int o = 0; o < NUM_VC; o++) busy_seen |= held[p][o];
    end
    if (busy !== busy_seen)
      fail($sformatf("busy %b with %0s output VC held", busy, busy_seen ? "an" : "no"));
  endtask

  // starvation under requests that are only withdrawn by grants
  task automatic fairness();
    bit withdrawn[NUM_PORTS];
    for (int i = 0; i < NUM_PORTS; i++) begin
      withdrawn[i] = 1'b0;
      for (int v = 0; v < NUM_VC; v++) begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (have_prev && prev_legal[i][v][p] && !prev_won[i][v][p] && !legal[i][v][p]) begin
            withdrawn[i] = 1'b1;
          end
        end
      end
    end
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int v = 0; v < NUM_VC; v++) begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (!legal[i][v][p]) begin
            wait_cycles[i][v][p] = 0;
            wait_clean[i][v][p]  = 1'b1;
            continue;
          end
          if (wait_cycles[i][v][p] == 0) wait_clean[i][v][p] = 1'b1;
          if (withdrawn[i]) wait_clean[i][v][p] = 1'b0;
          wait_cycles[i][v][p]++;
          if (wait_clean[i][v][p] && wait_cycles[i][v][p] > max_wait) begin
            max_wait = wait_cycles[i][v][p];
          end
          if (wait_clean[i][v][p] && wait_cycles[i][v][p] > STARVE_MAX) begin
            fail($sformatf(
                 "input %0d vc %0d waits %0d cycles for output %0d", i, v, wait_cycles[i][v][p], p
                 ));
          end
          if (won(i, v, p)) wait_cycles[i][v][p] = 0;
        end
      end
    end
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int v = 0; v < NUM_VC; v++) begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          prev_legal[i][v][p] = legal[i][v][p];
          prev_won[i][v][p]   = won(i, v, p);
        end
      end
    end
    have_prev = 1'b1;
  endtask

  task automatic clear_waits();
    have_prev = 1'b0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int v = 0; v < NUM_VC; v++) begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          wait_cycles[i][v][p] = 0;
          wait_clean[i][v][p]  = 1'b1;
        end
      end
    end
  endtask

  // shadow ownership from the grants
  task automatic track();
    for (int p = 0; p < NUM_PORTS; p++) begin
      int i;
      int v;
      int o;
      if (!out_gnt[p]) continue;
      i = out_in[p*PORT_W+:PORT_W];
      if (i >= NUM_PORTS) continue;
      v = in_vc[i*VC_W+:VC_W];
      o = out_vc_of(v, p);
      if (!is_rsp(v)) continue;
      if (front_head[i*NUM_VC+v] && !front_tail[i*NUM_VC+v]) begin
        held[p][o] = 1'b1;
        owner_in[p][o] = i;
        owner_vc[p][o] = v;
      end else if (front_tail[i*NUM_VC+v]) begin
        held[p][o] = 1'b0;
      end
    end
  endtask

  initial begin
    errors   = 0;
    checks   = 0;
    cycles   = 0;
    grants   = 0;
    max_wait = 0;
    clear_waits();
  end

  always @(negedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int o = 0; o < NUM_VC; o++) held[p][o] = 1'b0;
      end
      clear_waits();
    end else begin
      cycles++;
      compare();
      legality();
      fairness();
      track();
    end
  end

endmodule
