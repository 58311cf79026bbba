module bn_input_unit_chk (
    clk,
    rst_n,
    rc_link_en,
    li_valid_lk,
    li_vc_lk,
    iu_in_valid_s1,
    iu_in_vc_s1,
    iu_in_head_s1,
    iu_in_tail_s1,
    iu_front_valid_s2,
    iu_front_res_s2,
    al_in_gnt_s2,
    al_in_vc_s2,
    al_in_ports_s2,
    iu_credit
);

  parameter int PORT_ID = 1;

  /* verilator lint_off UNUSEDPARAM */
  `include "bn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input logic clk;
  input logic rst_n;
  input logic rc_link_en;
  input logic li_valid_lk;
  input logic [VC_W-1:0] li_vc_lk;
  input logic iu_in_valid_s1;
  input logic [VC_W-1:0] iu_in_vc_s1;
  input logic iu_in_head_s1;
  input logic iu_in_tail_s1;
  input logic [NUM_VC-1:0] iu_front_valid_s2;
  input logic [NUM_VC*NUM_PORTS-1:0] iu_front_res_s2;
  input logic al_in_gnt_s2;
  input logic [VC_W-1:0] al_in_vc_s2;
  input logic [NUM_PORTS-1:0] al_in_ports_s2;
  input logic [NUM_VC-1:0] iu_credit;

  // buffers this port should have
  function automatic bit vc_built(input int vc);
    if (PORT_ID == int'(PORT_L)) return vc < NUM_VCC;
    if (PORT_ID == int'(PORT_U) || PORT_ID == int'(PORT_D)) return vc >= NUM_VCC;
    return 1'b1;
  endfunction

  function automatic int vc_depth(input int vc);
    return (vc % NUM_VCC == int'(VCC_RSP)) ? VC_DEPTH_RSP : VC_DEPTH;
  endfunction

  logic [NUM_VC-1:0] built;
  logic [NUM_PORTS-1:0] res[NUM_VC];
  logic [NUM_VC-1:0] pop;
  logic [NUM_VC-1:0] pop_q;
  logic [NUM_VC-1:0] open_packet;
  int occupancy[NUM_VC];

  always_comb begin
    for (int vc = 0; vc < NUM_VC; vc++) begin
      built[vc] = vc_built(vc);
      res[vc] = iu_front_res_s2[vc*NUM_PORTS+:NUM_PORTS];
      pop[vc] = al_in_gnt_s2 && int'(al_in_vc_s2) == vc && iu_front_valid_s2[vc] &&
          (res[vc] & ~al_in_ports_s2) == '0;
    end
  end

  // reference occupancy and packet state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_q <= '0;
      open_packet <= '0;
      for (int vc = 0; vc < NUM_VC; vc++) occupancy[vc] <= 0;
    end else begin
      pop_q <= pop;
      for (int vc = 0; vc < NUM_VC; vc++) begin
        occupancy[vc] <= occupancy[vc] + int'(iu_in_valid_s1 && int'(iu_in_vc_s1) == vc && built[vc])
            - int'(pop[vc]);
      end
      if (iu_in_valid_s1) open_packet[iu_in_vc_s1] <= !iu_in_tail_s1;
    end
  end

  // arrivals
  a_arrival_built :
  assert property (@(posedge clk) disable iff (!rst_n) li_valid_lk && rc_link_en |-> built[li_vc_lk])
  else
    $error(
        "bn_input_unit_chk: port %0d flit on VC %0d, which has no buffer",
        PORT_ID,
        $sampled(
            li_vc_lk
        )
    );

  a_credit_respected :
  assert property (@(posedge clk) disable iff (!rst_n)
    iu_in_valid_s1 && built[iu_in_vc_s1] |-> occupancy[iu_in_vc_s1] < vc_depth(
      int'(iu_in_vc_s1)
  ))
  else $error("bn_input_unit_chk: port %0d push into full VC %0d", PORT_ID, $sampled(iu_in_vc_s1));

  a_body_in_packet :
  assert property (@(posedge clk) disable iff (!rst_n)
    iu_in_valid_s1 && !iu_in_head_s1 |-> open_packet[iu_in_vc_s1])
  else
    $error(
        "bn_input_unit_chk: port %0d body flit on VC %0d after a tail",
        PORT_ID,
        $sampled(
            iu_in_vc_s1
        )
    );

  a_head_after_tail :
  assert property (@(posedge clk) disable iff (!rst_n)
    iu_in_valid_s1 && iu_in_head_s1 |-> !open_packet[iu_in_vc_s1])
  else
    $error(
        "bn_input_unit_chk: port %0d head on VC %0d inside a packet", PORT_ID, $sampled(iu_in_vc_s1)
    );

  // grants
  a_grant_front :
  assert property (@(posedge clk) disable iff (!rst_n) al_in_gnt_s2 |-> iu_front_valid_s2[al_in_vc_s2])
  else $error("bn_input_unit_chk: port %0d grant to empty VC %0d", PORT_ID, $sampled(al_in_vc_s2));

  a_grant_ports :
  assert property (@(posedge clk) disable iff (!rst_n)
    al_in_gnt_s2 |-> al_in_ports_s2 != '0 && (al_in_ports_s2 & ~res[al_in_vc_s2]) == '0)
  else
    $error(
        "bn_input_unit_chk: port %0d grant of ports %b outside residual %b",
        PORT_ID,
        $sampled(
            al_in_ports_s2
        ),
        $sampled(
            res[al_in_vc_s2]
        )
    );

  // credits
  a_credit_per_pop :
  assert property (@(posedge clk) disable iff (!rst_n) iu_credit == pop_q)
  else
    $error(
        "bn_input_unit_chk: port %0d credits %b after pops %b",
        PORT_ID,
        $sampled(
            iu_credit
        ),
        $sampled(
            pop_q
        )
    );

  // per-VC invariants
  for (genvar vc = 0; vc < NUM_VC; vc++) begin : g_vc
    a_residual_nonempty :
    assert property (@(posedge clk) disable iff (!rst_n) iu_front_valid_s2[vc] |-> res[vc] != '0)
    else
      $error("bn_input_unit_chk: port %0d VC %0d holds a flit with an empty residual", PORT_ID, vc);

    a_front_matches_occupancy :
    assert property (@(posedge clk) disable iff (!rst_n) iu_front_valid_s2[vc] == (occupancy[vc] != 0))
    else
      $error(
          "bn_input_unit_chk: port %0d VC %0d front valid against occupancy %0d",
          PORT_ID,
          vc,
          $sampled(
              occupancy[vc]
          )
      );

    if (!vc_built(vc)) begin : g_unbuilt
      a_unbuilt_quiet :
      assert property (@(posedge clk) disable iff (!rst_n)
        !iu_front_valid_s2[vc] && res[vc] == '0 && !iu_credit[vc])
      else $error("bn_input_unit_chk: port %0d VC %0d has no buffer but is active", PORT_ID, vc);
    end
  end

endmodule

bind bn_input_unit bn_input_unit_chk #(
    .PORT_ID(PORT_ID)
) u_bn_input_unit_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rc_link_en(rc_link_en),
    .li_valid_lk(li_valid_lk),
    .li_vc_lk(li_vc_lk),
    .iu_in_valid_s1(iu_in_valid_s1),
    .iu_in_vc_s1(iu_in_vc_s1),
    .iu_in_head_s1(iu_in_head_s1),
    .iu_in_tail_s1(iu_in_tail_s1),
    .iu_front_valid_s2(iu_front_valid_s2),
    .iu_front_res_s2(iu_front_res_s2),
    .al_in_gnt_s2(al_in_gnt_s2),
    .al_in_vc_s2(al_in_vc_s2),
    .al_in_ports_s2(al_in_ports_s2),
    .iu_credit(iu_credit)
);
