module bn_alloc_chk (
    clk,
    rst_n,
    iu_front_valid_s2,
    iu_front_res_s2,
    iu_front_head_s2,
    iu_front_tail_s2,
    ou_credit_ok_s2,
    al_in_gnt_s2,
    al_in_vc_s2,
    al_in_ports_s2,
    al_out_gnt_s2,
    al_out_in_s2,
    al_out_vc_s2,
    al_busy,
    al_pick_s2,
    al_held
);

  parameter [6:0] PORT_EN = 7'h7f;

  // the shared definitions are wider than this checker needs
  /* verilator lint_off UNUSEDPARAM */
  `include "bn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam NUM_SETS = NUM_VC / NUM_VCC;

  input clk;
  input rst_n;
  input [NUM_PORTS*NUM_VC-1:0] iu_front_valid_s2;
  input [NUM_PORTS*NUM_VC*NUM_PORTS-1:0] iu_front_res_s2;
  input [NUM_PORTS*NUM_VC-1:0] iu_front_head_s2;
  input [NUM_PORTS*NUM_VC-1:0] iu_front_tail_s2;
  input [NUM_PORTS*NUM_VC-1:0] ou_credit_ok_s2;
  input [NUM_PORTS-1:0] al_in_gnt_s2;
  input [NUM_PORTS*VC_W-1:0] al_in_vc_s2;
  input [NUM_PORTS*NUM_PORTS-1:0] al_in_ports_s2;
  input [NUM_PORTS-1:0] al_out_gnt_s2;
  input [NUM_PORTS*PORT_W-1:0] al_out_in_s2;
  input [NUM_PORTS*VC_W-1:0] al_out_vc_s2;
  input al_busy;
  input [NUM_PORTS*NUM_VC-1:0] al_pick_s2;
  input [NUM_PORTS*NUM_SETS-1:0] al_held;

  // a chosen request is served within NUM_PORTS cycles, because every grant
  // of an output moves its pointer closer to a waiting input
  localparam OUT_WAIT_MAX = NUM_PORTS;

  // a VC that keeps requesting is picked within NUM_VC grants of its input
  localparam IN_WAIT_MAX = NUM_VC;

  // while no request of an input is withdrawn without a grant, the input wins
  // some output within NUM_VC * (NUM_PORTS - 1) + 1 cycles, a given VC within
  // IN_WAIT_MAX such wins and a given port within NUM_PORTS wins of that VC,
  // so a port request waits at most 2744 cycles
  localparam STARVE_MAX = NUM_PORTS * IN_WAIT_MAX * (NUM_VC * (NUM_PORTS - 1) + 1);
  localparam STARVE_W = 12;

  function automatic [VC_W-1:0] out_vc(input [VC_W-1:0] vc, input [PORT_W-1:0] port);
    if (port == PORT_L) out_vc = {1'b0, vc[VCC_W-1:0]};
    else if (port == PORT_U || port == PORT_D) out_vc = {1'b1, vc[VCC_W-1:0]};
    else out_vc = vc;
  endfunction

  // shadow ownership, built from the grants alone
  logic sh_held[NUM_PORTS][NUM_VC];
  logic [PORT_W-1:0] sh_in[NUM_PORTS][NUM_VC];
  logic [VC_W-1:0] sh_vc[NUM_PORTS][NUM_VC];

  // legal requests and grant views
  logic chk_req[NUM_PORTS][NUM_VC][NUM_PORTS];
  logic chk_gnt[NUM_PORTS][NUM_VC][NUM_PORTS];
  logic chk_pick_req[NUM_PORTS][NUM_PORTS];
  logic chk_vc_req[NUM_PORTS][NUM_VC];
  logic chk_withdraw[NUM_PORTS];
  logic [PORT_W-1:0] win_in[NUM_PORTS];
  logic [VC_W-1:0] win_vc[NUM_PORTS];
  logic win_head[NUM_PORTS];
  logic win_tail[NUM_PORTS];
  logic any_req;

  always_comb begin
    any_req = 1'b0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int v = 0; v < NUM_VC; v++) begin
        chk_vc_req[i][v] = 1'b0;
        for (int p = 0; p < NUM_PORTS; p++) begin
          logic [VC_W-1:0] ovc;
          ovc = out_vc(v[VC_W-1:0], p[PORT_W-1:0]);
          chk_req[i][v][p] = PORT_EN[i] && PORT_EN[p] && iu_front_valid_s2[i*NUM_VC+v] &&
              iu_front_res_s2[(i*NUM_VC+v)*NUM_PORTS+p] && ou_credit_ok_s2[p*NUM_VC+int'(ovc)] &&
              (!sh_held[p][ovc] || (sh_in[p][ovc] == i[PORT_W-1:0] && sh_vc[p][ovc] == v[VC_W-1:0]));
          chk_gnt[i][v][p] = al_in_ports_s2[i*NUM_PORTS+p] &&
              al_in_vc_s2[i*VC_W+:VC_W] == v[VC_W-1:0];
          chk_vc_req[i][v] |= chk_req[i][v][p];
          any_req |= chk_req[i][v][p];
        end
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        chk_pick_req[i][p] = 1'b0;
        for (int v = 0; v < NUM_VC; v++) begin
          chk_pick_req[i][p] |= al_pick_s2[i*NUM_VC+v] && chk_req[i][v][p];
        end
      end
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      win_in[p]   = al_out_in_s2[p*PORT_W+:PORT_W];
      win_vc[p]   = al_in_vc_s2[win_in[p]*VC_W+:VC_W];
      win_head[p] = iu_front_head_s2[win_in[p]*NUM_VC+win_vc[p]];
      win_tail[p] = iu_front_tail_s2[win_in[p]*NUM_VC+win_vc[p]];
    end
  end

  // shadow ownership update
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int o = 0; o < NUM_VC; o++) begin
          sh_held[p][o] <= 1'b0;
          sh_in[p][o]   <= '0;
          sh_vc[p][o]   <= '0;
        end
      end
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (al_out_gnt_s2[p] && win_vc[p][VCC_W-1:0] == VCC_RSP) begin
          if (win_head[p] && !win_tail[p]) begin
            sh_held[p][al_out_vc_s2[p*VC_W+:VC_W]] <= 1'b1;
            sh_in[p][al_out_vc_s2[p*VC_W+:VC_W]]   <= win_in[p];
            sh_vc[p][al_out_vc_s2[p*VC_W+:VC_W]]   <= win_vc[p];
          end else if (win_tail[p]) begin
            sh_held[p][al_out_vc_s2[p*VC_W+:VC_W]] <= 1'b0;
          end
        end
      end
    end
  end

  // requests withdrawn without a grant
  logic prev_req[NUM_PORTS][NUM_VC][NUM_PORTS];
  logic prev_gnt[NUM_PORTS][NUM_VC][NUM_PORTS];
  logic prev_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prev_valid <= 1'b0;
    end else begin
      prev_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    prev_req <= chk_req;
    prev_gnt <= chk_gnt;
  end

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      chk_withdraw[i] = 1'b0;
      for (int v = 0; v < NUM_VC; v++) begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          chk_withdraw[i] |= prev_valid && prev_req[i][v][p] && !prev_gnt[i][v][p] &&
              !chk_req[i][v][p];
        end
      end
    end
  end

  // known outputs
  ap_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {al_in_gnt_s2, al_in_ports_s2, al_out_gnt_s2, al_busy}
  ));

  ap_known_fields :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {al_in_vc_s2, al_out_in_s2, al_out_vc_s2}
  ));

  // a request never goes without some grant
  ap_progress :
  assert property (@(posedge clk) disable iff (!rst_n) any_req |-> |al_out_gnt_s2);

  ap_busy :
  assert property (@(posedge clk) disable iff (!rst_n) al_busy == |al_held);

  genvar gp;
  genvar gi;
  genvar gs;

  generate
    for (gp = 0; gp < NUM_PORTS; gp++) begin : g_out

      // grant only to a legal request
      ap_grant_legal :
      assert property (@(posedge clk) disable iff (!rst_n)
        al_out_gnt_s2[gp] |-> chk_req[win_in[gp]][win_vc[gp]][gp]);

      ap_out_vc :
      assert property (@(posedge clk) disable iff (!rst_n)
        al_out_gnt_s2[gp] |-> al_out_vc_s2[gp*VC_W+:VC_W] == out_vc(
          win_vc[gp], gp
      ));

      ap_out_in_range :
      assert property (@(posedge clk) disable iff (!rst_n)
        al_out_gnt_s2[gp] |-> win_in[gp] < NUM_PORTS);

      // input and output views agree
      for (gi = 0; gi < NUM_PORTS; gi++) begin : g_view
        ap_views :
        assert property (@(posedge clk) disable iff (!rst_n)
          al_in_ports_s2[gi*NUM_PORTS+gp] ==
            (al_out_gnt_s2[gp] && al_out_in_s2[gp*PORT_W+:PORT_W] == gi));
      end

      // ownership against the shadow
      for (gs = 0; gs < NUM_SETS; gs++) begin : g_set
        localparam [VC_W-1:0] HOLD_VC = gs * NUM_VCC + VCC_RSP;

        logic owner_tail;
        logic owner_tail_q;
        logic held_q;

        ap_held :
        assert property (@(posedge clk) disable iff (!rst_n)
          al_held[gp*NUM_SETS+gs] == sh_held[gp][HOLD_VC]);

        assign owner_tail = al_out_gnt_s2[gp] && al_out_vc_s2[gp*VC_W+:VC_W] == HOLD_VC &&
            win_tail[gp] && win_in[gp] == sh_in[gp][HOLD_VC] && win_vc[gp] == sh_vc[gp][HOLD_VC];

        // history kept in flops, because Verilator misread $past of this net

        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            owner_tail_q <= 1'b0;
            held_q <= 1'b0;
          end else begin
            owner_tail_q <= owner_tail;
            held_q <= al_held[gp*NUM_SETS+gs];
          end
        end

        ap_release_by_tail :
        assert property (@(posedge clk) disable iff (!rst_n)
          held_q && !al_held[gp*NUM_SETS+gs] |-> owner_tail_q);
      end
    end
  endgenerate

  generate
    for (gi = 0; gi < NUM_PORTS; gi++) begin : g_in

      ap_in_gnt :
      assert property (@(posedge clk) disable iff (!rst_n)
        al_in_gnt_s2[gi] == |al_in_ports_s2[gi*NUM_PORTS+:NUM_PORTS]);

      ap_pick_onehot :
      assert property (@(posedge clk) disable iff (!rst_n) $onehot0(al_pick_s2[gi*NUM_VC+:NUM_VC]));

      ap_pick_vc :
      assert property (@(posedge clk) disable iff (!rst_n)
        al_in_gnt_s2[gi] |-> al_pick_s2[gi*NUM_VC+al_in_vc_s2[gi*VC_W+:VC_W]]);

      if (!PORT_EN[gi]) begin : g_off
        ap_port_off :
        assert property (@(posedge clk) disable iff (!rst_n)
          !al_in_gnt_s2[gi] && !al_out_gnt_s2[gi]);
      end
    end
  endgenerate

  // wait counters
  logic [PORT_W-1:0] out_wait[NUM_PORTS][NUM_PORTS];
  logic [VC_W-1:0] in_wait[NUM_PORTS][NUM_VC];
  logic [STARVE_W-1:0] starve_wait[NUM_PORTS][NUM_VC][NUM_PORTS];
  logic starve_clean[NUM_PORTS][NUM_VC][NUM_PORTS];
  logic out_unfair;
  logic in_unfair;
  logic starved;

  logic other_gnt[NUM_PORTS][NUM_VC];
  logic waiting[NUM_PORTS][NUM_VC][NUM_PORTS];

  always_comb begin
    out_unfair = 1'b0;
    in_unfair = 1'b0;
    starved = 1'b0;
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int v = 0; v < NUM_VC; v++) begin
        other_gnt[i][v] = al_in_gnt_s2[i] && al_in_vc_s2[i*VC_W+:VC_W] != v[VC_W-1:0];
        for (int p = 0; p < NUM_PORTS; p++)
        waiting[i][v][p] = chk_req[i][v][p] && !chk_gnt[i][v][p];
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        out_unfair |= out_wait[i][p] == PORT_W'(OUT_WAIT_MAX - 1) && chk_pick_req[i][p] &&
            !al_in_ports_s2[i*NUM_PORTS+p];
      end
      for (int v = 0; v < NUM_VC; v++) begin
        in_unfair |= in_wait[i][v] == VC_W'(IN_WAIT_MAX - 1) && chk_vc_req[i][v] && other_gnt[i][v];
        for (int p = 0; p < NUM_PORTS; p++) begin
          starved |= starve_clean[i][v][p] && !chk_withdraw[i] && waiting[i][v][p] &&
              starve_wait[i][v][p] == STARVE_W'(STARVE_MAX - 1);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        for (int p = 0; p < NUM_PORTS; p++) out_wait[i][p] <= '0;
        for (int v = 0; v < NUM_VC; v++) begin
          in_wait[i][v] <= '0;
          for (int p = 0; p < NUM_PORTS; p++) begin
            starve_wait[i][v][p]  <= '0;
            starve_clean[i][v][p] <= 1'b1;
          end
        end
      end
    end else begin
      for (int i = 0; i < NUM_PORTS; i++) begin
        for (int p = 0; p < NUM_PORTS; p++) begin
          if (chk_pick_req[i][p] && !al_in_ports_s2[i*NUM_PORTS+p])
            out_wait[i][p] <= out_wait[i][p] + 1'b1;
          else out_wait[i][p] <= '0;
        end
        for (int v = 0; v < NUM_VC; v++) begin
          if (!chk_vc_req[i][v] || (al_in_gnt_s2[i] && !other_gnt[i][v])) in_wait[i][v] <= '0;
          else if (other_gnt[i][v]) in_wait[i][v] <= in_wait[i][v] + 1'b1;
          for (int p = 0; p < NUM_PORTS; p++) begin
            if (waiting[i][v][p]) begin
              starve_wait[i][v][p]  <= starve_wait[i][v][p] + 1'b1;
              starve_clean[i][v][p] <= starve_clean[i][v][p] && !chk_withdraw[i];
            end else begin
              starve_wait[i][v][p]  <= '0;
              starve_clean[i][v][p] <= 1'b1;
            end
          end
        end
      end
    end
  end

  // round-robin and starvation bounds
  ap_out_fair :
  assert property (@(posedge clk) disable iff (!rst_n) !out_unfair);

  ap_in_fair :
  assert property (@(posedge clk) disable iff (!rst_n) !in_unfair);

  ap_no_starve :
  assert property (@(posedge clk) disable iff (!rst_n) !starved);

endmodule

bind bn_alloc bn_alloc_chk #(
    .PORT_EN(PORT_EN)
) u_bn_alloc_chk (
    .clk(clk),
    .rst_n(rst_n),
    .iu_front_valid_s2(iu_front_valid_s2),
    .iu_front_res_s2(iu_front_res_s2),
    .iu_front_head_s2(iu_front_head_s2),
    .iu_front_tail_s2(iu_front_tail_s2),
    .ou_credit_ok_s2(ou_credit_ok_s2),
    .al_in_gnt_s2(al_in_gnt_s2),
    .al_in_vc_s2(al_in_vc_s2),
    .al_in_ports_s2(al_in_ports_s2),
    .al_out_gnt_s2(al_out_gnt_s2),
    .al_out_in_s2(al_out_in_s2),
    .al_out_vc_s2(al_out_vc_s2),
    .al_busy(al_busy),
    .al_pick_s2(al_pick_s2),
    .al_held(al_held)
);
