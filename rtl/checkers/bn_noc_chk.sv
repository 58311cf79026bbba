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

      // drained when the switch reaches the tile
      a_drained_at_switch :
      assert property (@(posedge clk) disable iff (!rs_rst_n)
        bc_switch[n] |-> !tile_busy && !tl_flag[n] && rq_count == '0)
      else $error("bn_noc_chk: node %0d holds work when the switch arrives", n);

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
