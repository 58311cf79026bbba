module bn_alloc_formal (
    clk,
    rst_n,
    iu_front_valid_s2,
    iu_front_res_s2,
    iu_front_head_s2,
    iu_front_tail_s2,
    ou_credit_ok_s2
);

  `include "bn_defs.vh"

  localparam NUM_SETS = NUM_VC / NUM_VCC;
  localparam NUM_HOLD = NUM_PORTS * NUM_SETS;

  input clk;
  input rst_n;
  input [NUM_PORTS*NUM_VC-1:0] iu_front_valid_s2;
  input [NUM_PORTS*NUM_VC*NUM_PORTS-1:0] iu_front_res_s2;
  input [NUM_PORTS*NUM_VC-1:0] iu_front_head_s2;
  input [NUM_PORTS*NUM_VC-1:0] iu_front_tail_s2;
  input [NUM_PORTS*NUM_VC-1:0] ou_credit_ok_s2;

  wire [NUM_PORTS-1:0] al_in_gnt_s2;
  wire [NUM_PORTS*VC_W-1:0] al_in_vc_s2;
  wire [NUM_PORTS*NUM_PORTS-1:0] al_in_ports_s2;
  wire [NUM_PORTS-1:0] al_out_gnt_s2;
  wire [NUM_PORTS*PORT_W-1:0] al_out_in_s2;
  wire [NUM_PORTS*VC_W-1:0] al_out_vc_s2;
  wire al_busy;

  bn_alloc #(
      .PORT_EN(7'h7f)
  ) u_alloc (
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
      .al_busy(al_busy)
  );

  // reset in the first cycle
  reg first_cycle = 1'b1;

  always @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  always_comb begin
    if (first_cycle) assume (!rst_n);
  end

  function automatic [VC_W-1:0] out_vc(input [VC_W-1:0] vc, input integer port);
    if (port == PORT_L) out_vc = {1'b0, vc[VCC_W-1:0]};
    else if (port == PORT_U || port == PORT_D) out_vc = {1'b1, vc[VCC_W-1:0]};
    else out_vc = vc;
  endfunction

  // grants seen from the input side
  logic [NUM_PORTS-1:0] one_winner;
  logic [PORT_W-1:0] win_in[NUM_PORTS];
  logic [VC_W-1:0] win_vc[NUM_PORTS];
  logic [VC_W-1:0] win_ovc[NUM_PORTS];
  logic [NUM_PORTS-1:0] win_head;
  logic [NUM_PORTS-1:0] win_tail;
  logic [NUM_PORTS-1:0] win_any;

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      int winners;
      winners = 0;
      win_in[p] = '0;
      win_vc[p] = '0;
      win_head[p] = 1'b0;
      win_tail[p] = 1'b0;
      for (int i = 0; i < NUM_PORTS; i++) begin
        if (al_in_ports_s2[i*NUM_PORTS+p]) begin
          winners = winners + 1;
          win_in[p] = i[PORT_W-1:0];
          win_vc[p] = al_in_vc_s2[i*VC_W+:VC_W];
          win_head[p] = iu_front_head_s2[i*NUM_VC+al_in_vc_s2[i*VC_W+:VC_W]];
          win_tail[p] = iu_front_tail_s2[i*NUM_VC+al_in_vc_s2[i*VC_W+:VC_W]];
        end
      end
      one_winner[p] = winners <= 1;
      win_any[p] = winners != 0;
      win_ovc[p] = out_vc(win_vc[p], p);
    end
  end

  // output VC ownership rebuilt from the grants
  logic [NUM_HOLD-1:0] own_held;
  logic [NUM_HOLD-1:0][PORT_W-1:0] own_in;
  logic [NUM_HOLD-1:0][VC_W-1:0] own_vc;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      own_held <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (al_out_gnt_s2[p] && win_vc[p][VCC_W-1:0] == VCC_RSP) begin
          if (win_head[p] && !win_tail[p]) begin
            own_held[p*NUM_SETS+win_ovc[p][VC_SET_BIT]] <= 1'b1;
          end else if (win_tail[p]) begin
            own_held[p*NUM_SETS+win_ovc[p][VC_SET_BIT]] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (al_out_gnt_s2[p] && win_vc[p][VCC_W-1:0] == VCC_RSP && win_head[p] && !win_tail[p]) begin
        own_in[p*NUM_SETS+win_ovc[p][VC_SET_BIT]] <= win_in[p];
        own_vc[p*NUM_SETS+win_ovc[p][VC_SET_BIT]] <= win_vc[p];
      end
    end
  end

  // request legality of every port an input won
  logic [NUM_PORTS*NUM_PORTS-1:0] grant_legal;

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        logic [VC_W-1:0] vc;
        logic [VC_W-1:0] ovc;
        int hold;
        vc = al_in_vc_s2[i*VC_W+:VC_W];
        ovc = out_vc(vc, p);
        hold = p * NUM_SETS + ovc[VC_SET_BIT];
        grant_legal[i*NUM_PORTS+p] = iu_front_valid_s2[i*NUM_VC+vc] &&
            iu_front_res_s2[(i*NUM_VC+vc)*NUM_PORTS+p] && ou_credit_ok_s2[p*NUM_VC+ovc] &&
            (vc[VCC_W-1:0] != VCC_RSP || !own_held[hold] ||
             (own_in[hold] == i[PORT_W-1:0] && own_vc[hold] == vc));
      end
    end
  end

  // one input per output, and both grant views agree
  genvar gp;
  genvar gi;
  genvar gh;
  generate
    for (gp = 0; gp < NUM_PORTS; gp++) begin : g_out
      fv_out_single :
      assert property (@(posedge clk) !rst_n || one_winner[gp]);

      fv_out_view :
      assert property (@(posedge clk) !rst_n ||
        (al_out_gnt_s2[gp] == win_any[gp] &&
         (!win_any[gp] || al_out_in_s2[gp*PORT_W+:PORT_W] == win_in[gp])));

      // all ports won by an input serve its one VC
      fv_out_vc :
      assert property (@(posedge clk) !rst_n || !al_out_gnt_s2[gp] ||
        al_out_vc_s2[gp*VC_W+:VC_W] == win_ovc[gp]);
    end

    for (gi = 0; gi < NUM_PORTS; gi++) begin : g_in
      wire [NUM_VC-1:0] pick = u_alloc.al_pick_s2[gi*NUM_VC+:NUM_VC];

      fv_in_view :
      assert property (@(posedge clk) !rst_n ||
        al_in_gnt_s2[gi] == |al_in_ports_s2[gi*NUM_PORTS+:NUM_PORTS]);

      fv_in_one_vc :
      assert property (@(posedge clk) !rst_n || (pick & (pick - 1'b1)) == '0);

      fv_in_picked :
      assert property (@(posedge clk) !rst_n || !al_in_gnt_s2[gi] ||
        u_alloc.al_pick_s2[gi*NUM_VC+al_in_vc_s2[gi*VC_W+:VC_W]]);

      for (gp = 0; gp < NUM_PORTS; gp++) begin : g_port
        fv_grant_legal :
        assert property (@(posedge clk) !rst_n || !al_in_ports_s2[gi*NUM_PORTS+gp] ||
          grant_legal[gi*NUM_PORTS+gp]);
      end
    end

    // ownership matches the grants, so it changes only at head and tail grants
    for (gh = 0; gh < NUM_HOLD; gh++) begin : g_hold
      fv_held :
      assert property (@(posedge clk) !rst_n || u_alloc.al_held[gh] == own_held[gh]);

      fv_owner :
      assert property (@(posedge clk) !rst_n || !own_held[gh] ||
        (u_alloc.al_owner_in[gh*PORT_W+:PORT_W] == own_in[gh] &&
         u_alloc.al_owner_vc[gh*VC_W+:VC_W] == own_vc[gh]));
    end
  endgenerate

  fv_busy :
  assert property (@(posedge clk) !rst_n || al_busy == |own_held);

  // reachability
  logic [NUM_PORTS-1:0] multi_port;

  always_comb begin
    for (int i = 0; i < NUM_PORTS; i++) begin
      multi_port[i] = $countones(al_in_ports_s2[i*NUM_PORTS+:NUM_PORTS]) > 1;
    end
  end

  fv_cover_fanout :
  cover property (@(posedge clk) rst_n && multi_port[PORT_E] && al_in_gnt_s2[PORT_L]);

  fv_cover_owned_release :
  cover property (@(posedge clk) rst_n && own_held[PORT_U*NUM_SETS+1] &&
    al_out_gnt_s2[PORT_U] && win_tail[PORT_U]);

endmodule
