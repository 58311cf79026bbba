module bn_output_unit_chk (
    clk,
    rst_n,
    rc_link_en,
    al_out_gnt_s2,
    al_out_vc_s2,
    ou_credit_ok_s2,
    ou_credit_cnt,
    dn_credit,
    ou_gnt_valid_s3,
    ou_sel_s3,
    lo_valid_lk,
    lo_vc_lk,
    lo_head_lk,
    lo_la_lk
);

  parameter int MESH_X = 4;
  parameter int MESH_Y = 4;
  parameter int MESH_Z = 4;
  parameter int NODE_ID = 0;
  parameter int PORT_ID = 1;

  `include "bn_defs.vh"
  `include "bn_mesh.vh"

  input logic clk;
  input logic rst_n;
  input logic rc_link_en;
  input logic al_out_gnt_s2;
  input logic [VC_W-1:0] al_out_vc_s2;
  input logic [NUM_VC-1:0] ou_credit_ok_s2;
  input logic [NUM_VC*VC_CNT_W-1:0] ou_credit_cnt;
  input logic [NUM_VC-1:0] dn_credit;
  input logic ou_gnt_valid_s3;
  input logic [NUM_PORTS-1:0] ou_sel_s3;
  input logic lo_valid_lk;
  input logic [VC_W-1:0] lo_vc_lk;
  input logic lo_head_lk;
  input logic [NUM_PORTS-1:0] lo_la_lk;

  localparam int NEXT_NODE = node_nbr(NODE_ID, PORT_ID);
  localparam bit IS_LOCAL = PORT_ID == int'(PORT_L);
  localparam bit IS_VERTICAL = PORT_ID == int'(PORT_U) || PORT_ID == int'(PORT_D);

  // VCs with a buffer behind this port, and their depth
  function automatic bit vc_exists(input int vc);
    if (IS_LOCAL) return vc < NUM_VCC;
    if (IS_VERTICAL) return vc >= NUM_VCC;
    return 1'b1;
  endfunction

  function automatic int vc_depth(input int vc);
    bit rsp = (vc % NUM_VCC) == int'(VCC_RSP);
    if (IS_LOCAL) return rsp ? EJ_DEPTH_RSP : EJ_DEPTH;
    return rsp ? VC_DEPTH_RSP : VC_DEPTH;
  endfunction

  // ports that the next router has, without the one facing back here
  function automatic logic [NUM_PORTS-1:0] next_ports();
    logic [NUM_PORTS-1:0] ports = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      ports[port] = port_exists(NEXT_NODE, port) != 0 && port != port_opposite(PORT_ID);
    end
    return ports;
  endfunction

  localparam logic [NUM_PORTS-1:0] NEXT_PORTS = IS_LOCAL ? '0 : next_ports();

  // grants and output register
  a_grant_vc_exists :
  assert property (@(posedge clk) disable iff (!rst_n) al_out_gnt_s2 |-> vc_exists(
      int'(al_out_vc_s2)
  ))
  else
    $error(
        "bn_output_unit_chk: node %0d port %0d grant on absent VC %0d",
        NODE_ID,
        PORT_ID,
        al_out_vc_s2
    );

  a_grant_has_credit :
  assert property (@(posedge clk) disable iff (!rst_n) al_out_gnt_s2 |-> ou_credit_ok_s2[al_out_vc_s2])
  else
    $error(
        "bn_output_unit_chk: node %0d port %0d grant on VC %0d without credit",
        NODE_ID,
        PORT_ID,
        al_out_vc_s2
    );

  a_select_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) ou_gnt_valid_s3 |-> $onehot(ou_sel_s3))
  else
    $error("bn_output_unit_chk: node %0d port %0d crossbar select %b", NODE_ID, PORT_ID, ou_sel_s3);

  a_leave_vc_exists :
  assert property (@(posedge clk) disable iff (!rst_n) lo_valid_lk |-> vc_exists(int'(lo_vc_lk)))
  else
    $error(
        "bn_output_unit_chk: node %0d port %0d flit left on absent VC %0d",
        NODE_ID,
        PORT_ID,
        lo_vc_lk
    );

  a_head_lookahead :
  assert property (@(posedge clk) disable iff (!rst_n)
    lo_valid_lk && lo_head_lk |-> (IS_LOCAL ? lo_la_lk == '0 : lo_la_lk != '0))
  else
    $error(
        "bn_output_unit_chk: node %0d port %0d head leaves with lookahead %b",
        NODE_ID,
        PORT_ID,
        lo_la_lk
    );

  a_lookahead_ports :
  assert property (@(posedge clk) disable iff (!rst_n)
    lo_valid_lk && lo_head_lk |-> (lo_la_lk & ~NEXT_PORTS) == '0)
  else
    $error(
        "bn_output_unit_chk: node %0d port %0d lookahead %b names a port the next router lacks or a turn back",
        NODE_ID,
        PORT_ID,
        lo_la_lk
    );

  // credit counters
  for (genvar vc = 0; vc < NUM_VC; vc++) begin : g_vc
    logic [VC_CNT_W-1:0] count;

    assign count = ou_credit_cnt[vc*VC_CNT_W+:VC_CNT_W];

    if (vc_exists(vc)) begin : g_counter
      logic take;

      assign take = al_out_gnt_s2 && int'(al_out_vc_s2) == vc;

      a_count_range :
      assert property (@(posedge clk) disable iff (!rst_n) int'(count) <= vc_depth(vc))
      else
        $error(
            "bn_output_unit_chk: node %0d port %0d VC %0d count %0d above depth",
            NODE_ID,
            PORT_ID,
            vc,
            count
        );

      a_credit_ok :
      assert property (@(posedge clk) disable iff (!rst_n) ou_credit_ok_s2[vc] == (count != '0))
      else
        $error(
            "bn_output_unit_chk: node %0d port %0d VC %0d credit_ok against count %0d",
            NODE_ID,
            PORT_ID,
            vc,
            count
        );

      a_no_overflow :
      assert property (@(posedge clk) disable iff (!rst_n)
        rc_link_en && dn_credit[vc] && !take |-> int'(count) < vc_depth(
          vc
      ))
      else
        $error(
            "bn_output_unit_chk: node %0d port %0d VC %0d credit returned to a full counter",
            NODE_ID,
            PORT_ID,
            vc
        );

      // count after the step of the previous cycle
      int   step_count_q;
      logic step_valid_q;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          step_valid_q <= 1'b0;
          step_count_q <= 0;
        end else begin
          step_valid_q <= rc_link_en;
          step_count_q <= int'(count) - int'(take) + int'(dn_credit[vc]);
        end
      end

      a_count_step :
      assert property (@(posedge clk) disable iff (!rst_n) step_valid_q |-> int'(count) == step_count_q)
      else
        $error(
            "bn_output_unit_chk: node %0d port %0d VC %0d count %0d, expected %0d",
            NODE_ID,
            PORT_ID,
            vc,
            count,
            step_count_q
        );

      a_retired_full :
      assert property (@(posedge clk) disable iff (!rst_n) !rc_link_en |=> int'(count) == vc_depth(
          vc
      ))
      else
        $error(
            "bn_output_unit_chk: node %0d port %0d VC %0d not held full on a retired link",
            NODE_ID,
            PORT_ID,
            vc
        );
    end else begin : g_absent
      a_absent_quiet :
      assert property (@(posedge clk) disable iff (!rst_n) !ou_credit_ok_s2[vc] && count == '0)
      else
        $error(
            "bn_output_unit_chk: node %0d port %0d absent VC %0d has credit", NODE_ID, PORT_ID, vc
        );
    end
  end

endmodule

bind bn_output_unit bn_output_unit_chk #(
    .MESH_X (MESH_X),
    .MESH_Y (MESH_Y),
    .MESH_Z (MESH_Z),
    .NODE_ID(NODE_ID),
    .PORT_ID(PORT_ID)
) u_bn_output_unit_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rc_link_en(rc_link_en),
    .al_out_gnt_s2(al_out_gnt_s2),
    .al_out_vc_s2(al_out_vc_s2),
    .ou_credit_ok_s2(ou_credit_ok_s2),
    .ou_credit_cnt(ou_credit_cnt),
    .dn_credit(dn_credit),
    .ou_gnt_valid_s3(ou_gnt_valid_s3),
    .ou_sel_s3(ou_sel_s3),
    .lo_valid_lk(lo_valid_lk),
    .lo_vc_lk(lo_vc_lk),
    .lo_head_lk(lo_head_lk),
    .lo_la_lk(lo_la_lk)
);
