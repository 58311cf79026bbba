module bn_noc_chk (
    clk,
    rst_n,
    rs_rst_n,
    rs_run,
    pready,
    req_tx_ready,
    snp_tx_ready,
    rsp_tx_ready,
    bc_switch,
    tl_flag,
    tl_rq_count,
    li_valid_lk
);

  parameter MESH_X = 4;
  parameter MESH_Y = 4;
  parameter MESH_Z = 4;

  `include "bn_defs.vh"
  `include "bn_mesh.vh"

  localparam MESH_PORTS = NUM_PORTS - 1;

  input clk;
  input rst_n;
  input rs_rst_n;
  input rs_run;
  input pready;
  input [NODES-1:0] req_tx_ready;
  input [NODES-1:0] snp_tx_ready;
  input [NODES-1:0] rsp_tx_ready;
  input [NODES-1:0] bc_switch;
  input [NODES-1:0] tl_flag;
  input [NODES*RQ_CNT_W-1:0] tl_rq_count;
  input [NODES*MESH_PORTS-1:0] li_valid_lk;

  // no handshake while in reset or before run
  a_ready_off_in_reset :
  assert property (@(posedge clk) !(rst_n && rs_run) |-> !pready && req_tx_ready == '0 && snp_tx_ready == '0 && rsp_tx_ready == '0)
  else $error("bn_noc_chk: ready high while reset is asserted or run is low");

  // every tile switches in the same cycle
  a_switch_together :
  assert property (@(posedge clk) disable iff (!rs_rst_n) bc_switch != '0 |-> bc_switch == '1)
  else $error("bn_noc_chk: the switch reaches the tiles in different cycles");

  genvar n;
  generate
    for (n = 0; n < NODES; n = n + 1) begin : g_tile_chk
      // tile internals, reached through the grid of the bound bn_noc
      wire tile_busy = g_node[n].u_tile.rt_busy | g_node[n].u_tile.ni_busy;
      wire link_en = g_node[n].u_tile.rc_link_en;
      wire run_epoch = g_node[n].u_tile.rc_epoch;
      wire inject_valid = g_node[n].u_tile.ni_valid_lk;
      wire inject_epoch = g_node[n].u_tile.ni_epoch_lk;
      wire [RQ_CNT_W-1:0] rq_count = tl_rq_count[n*RQ_CNT_W+:RQ_CNT_W];
      wire eject_valid = g_node[n].u_tile.rt_lo_valid_lk[0];

      // drained when the switch reaches the tile
      a_drained_at_switch :
      assert property (@(posedge clk) disable iff (!rs_rst_n)
        bc_switch[n] |-> !tile_busy && !tl_flag[n] && rq_count == '0)
      else $error("bn_noc_chk: node %0d holds work when the switch arrives", n);

      // links into the tile and its ejection, read without the busy flags
      a_links_empty_at_switch :
      assert property (@(posedge clk) disable iff (!rs_rst_n)
        bc_switch[n] |-> li_valid_lk[n*MESH_PORTS+:MESH_PORTS] == '0 && !eject_valid)
      else $error("bn_noc_chk: a link into node %0d carries a flit when the switch arrives", n);

      // A send accepted in the switch cycle enters the router after the banks flip, so it must
      // already carry the new epoch.
      a_inject_epoch :
      assert property (@(posedge clk) disable iff (!rs_rst_n)
        inject_valid |-> inject_epoch == (run_epoch ^ bc_switch[n]))
      else $error("bn_noc_chk: node %0d injects a flit of another epoch", n);

      // retired vertical links carry nothing
      if (port_exists(n, PORT_U) != 0) begin : g_up
        a_retired_up_idle :
        assert property (@(posedge clk) disable iff (!rs_rst_n)
          li_valid_lk[n*MESH_PORTS+PORT_U-1] |-> link_en)
        else $error("bn_noc_chk: flit arrives on the retired Up port of node %0d", n);
      end
      if (port_exists(n, PORT_D) != 0) begin : g_down
        a_retired_down_idle :
        assert property (@(posedge clk) disable iff (!rs_rst_n)
          li_valid_lk[n*MESH_PORTS+PORT_D-1] |-> link_en)
        else $error("bn_noc_chk: flit arrives on the retired Down port of node %0d", n);
      end
    end
  endgenerate

  // credit balance of every mesh link, sender output to receiver input
  genvar port;
  genvar vc;
  generate
    for (n = 0; n < NODES; n = n + 1) begin : g_link_chk
      for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_port
        if (port == PORT_L || port_exists(n, port) != 0) begin : g_on
          localparam integer NEXT = node_nbr(n, port);
          localparam integer BACK = port_opposite(port);
          localparam VERTICAL = port == PORT_U || port == PORT_D;

          // sender side
          wire [NUM_VC*VC_CNT_W-1:0] count =
              g_node[n].u_tile.u_router.g_output[port].g_unit.u_output.ou_credit_cnt;
          wire granted = g_node[n].u_tile.u_router.g_output[port].g_unit.u_output.ou_gnt_valid_s3;
          wire [VC_W-1:0] granted_vc =
              g_node[n].u_tile.u_router.g_output[port].g_unit.u_output.ou_vc_s3;
          wire on_link = g_node[n].u_tile.u_router.g_output[port].g_unit.u_output.lo_valid_lk;
          wire [VC_W-1:0] on_link_vc =
              g_node[n].u_tile.u_router.g_output[port].g_unit.u_output.lo_vc_lk;

          // receiver side, the sinks of the network interface behind Local
          wire arriving;
          wire [VC_W-1:0] arriving_vc;
          wire [NUM_VC*VC_CNT_W-1:0] stored;
          wire [NUM_VC*VC_CNT_W-1:0] returning;

          if (port == PORT_L) begin : g_eject
            assign arriving = 1'b0;
            assign arriving_vc = '0;
            assign stored = {
              {(NUM_VC - NUM_VCC) * VC_CNT_W{1'b0}},
              VC_CNT_W'(g_node[n].u_tile.u_ni.ni_rsp_count),
              VC_CNT_W'(g_node[n].u_tile.u_ni.ni_snp2_count),
              VC_CNT_W'(g_node[n].u_tile.u_ni.ni_snp1_count),
              VC_CNT_W'(g_node[n].u_tile.u_ni.ni_req_count)
            };
            assign returning = {
              {(NUM_VC - NUM_VCC) * VC_CNT_W{1'b0}},
              VC_CNT_W'(g_node[n].u_tile.u_ni.u_rsp_sink.ni_pending_q),
              VC_CNT_W'(g_node[n].u_tile.u_ni.ni_snp2_credit),
              VC_CNT_W'(g_node[n].u_tile.u_ni.ni_snp1_credit),
              VC_CNT_W'(g_node[n].u_tile.u_ni.ni_req_credit)
            };
          end else begin : g_mesh
            assign arriving =
                g_node[NEXT].u_tile.u_router.g_input[BACK].g_unit.u_input.iu_in_valid_s1;
            assign arriving_vc =
                g_node[NEXT].u_tile.u_router.g_input[BACK].g_unit.u_input.iu_in_vc_s1;
            for (vc = 0; vc < NUM_VC; vc = vc + 1) begin : g_vc
              if (!VERTICAL || vc >= NUM_VCC) begin : g_buf
                assign stored[vc*VC_CNT_W+:VC_CNT_W] = g_node[NEXT].u_tile.u_router.g_input[BACK]
                    .g_unit.u_input.g_vc[vc].g_buf.u_buf.ff_count_q;
              end else begin : g_none
                assign stored[vc*VC_CNT_W+:VC_CNT_W] = '0;
              end
              assign returning[vc*VC_CNT_W+:VC_CNT_W] = VC_CNT_W'(
                  g_node[NEXT].u_tile.u_router.g_input[BACK].g_unit.u_input.iu_credit_q[vc]);
            end
          end

          bn_link_chk #(
              .NODE_ID(n),
              .PORT_ID(port),
              .VC_SET (port == PORT_L ? 8'h0f : VERTICAL ? 8'hf0 : 8'hff)
          ) u_link_chk (
              .clk          (clk),
              .rst_n        (rs_rst_n),
              .cr_count     (count),
              .cr_gnt_valid (granted),
              .cr_gnt_vc    (granted_vc),
              .cr_link_valid(on_link),
              .cr_link_vc   (on_link_vc),
              .cr_in_valid  (arriving),
              .cr_in_vc     (arriving_vc),
              .cr_stored    (stored),
              .cr_returning (returning)
          );
        end
      end

      // injection, network interface to the Local input
      wire [NUM_VC*VC_CNT_W-1:0] inject_count;
      wire [NUM_VC*VC_CNT_W-1:0] inject_stored;
      wire [NUM_VC*VC_CNT_W-1:0] inject_returning;
      wire inject_arriving = g_node[n].u_tile.u_router.g_input[PORT_L].g_unit.u_input.iu_in_valid_s1;
      wire [VC_W-1:0] inject_arriving_vc =
          g_node[n].u_tile.u_router.g_input[PORT_L].g_unit.u_input.iu_in_vc_s1;

      for (vc = 0; vc < NUM_VC; vc = vc + 1) begin : g_inject_vc
        if (vc < NUM_VCC) begin : g_buf
          assign inject_count[vc*VC_CNT_W+:VC_CNT_W] = g_node[n].u_tile.u_ni.u_inject.ni_credit_q[vc];
          assign inject_stored[vc*VC_CNT_W+:VC_CNT_W] = g_node[n].u_tile.u_router.g_input[PORT_L]
              .g_unit.u_input.g_vc[vc].g_buf.u_buf.ff_count_q;
        end else begin : g_none
          assign inject_count[vc*VC_CNT_W+:VC_CNT_W]  = '0;
          assign inject_stored[vc*VC_CNT_W+:VC_CNT_W] = '0;
        end
        assign inject_returning[vc*VC_CNT_W+:VC_CNT_W] = VC_CNT_W'(
            g_node[n].u_tile.u_router.g_input[PORT_L].g_unit.u_input.iu_credit_q[vc]);
      end

      bn_link_chk #(
          .NODE_ID(n),
          .PORT_ID(PORT_L),
          .INJECT (1'b1),
          .VC_SET (8'h0f)
      ) u_inject_chk (
          .clk          (clk),
          .rst_n        (rs_rst_n),
          .cr_count     (inject_count),
          .cr_gnt_valid (1'b0),
          .cr_gnt_vc    ('0),
          .cr_link_valid(1'b0),
          .cr_link_vc   ('0),
          .cr_in_valid  (inject_arriving),
          .cr_in_vc     (inject_arriving_vc),
          .cr_stored    (inject_stored),
          .cr_returning (inject_returning)
      );
    end
  endgenerate

endmodule

bind bn_noc bn_noc_chk #(
    .MESH_X(MESH_X),
    .MESH_Y(MESH_Y),
    .MESH_Z(MESH_Z)
) u_noc_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .rs_rst_n    (rs_rst_n),
    .rs_run      (rs_run),
    .pready      (pready),
    .req_tx_ready(req_tx_ready),
    .snp_tx_ready(snp_tx_ready),
    .rsp_tx_ready(rsp_tx_ready),
    .bc_switch   (bc_switch),
    .tl_flag     (tl_flag),
    .tl_rq_count (tl_rq_count),
    .li_valid_lk (li_valid_lk)
);
