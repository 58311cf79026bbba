module bn_router (
    clk,
    rst_n,
    li_valid_lk,
    li_vc_lk,
    li_head_lk,
    li_tail_lk,
    li_epoch_lk,
    li_la_lk,
    li_flit_lk,
    rt_credit,
    lo_valid_lk,
    lo_vc_lk,
    lo_head_lk,
    lo_tail_lk,
    lo_epoch_lk,
    lo_la_lk,
    lo_flit_lk,
    dn_credit,
    rc_epoch,
    rc_mode,
    rc_dir,
    rc_link_en,
    rt_busy,
    rt_trav
);

  parameter MESH_X = 4;
  parameter MESH_Y = 4;
  parameter MESH_Z = 4;
  parameter NODE_ID = 0;

  `include "bn_defs.vh"
  `include "bn_mesh.vh"

  input clk;
  input rst_n;

  // links into the input registers, port p at lane p (port 0 is the NI's injection)
  /* verilator lint_off UNUSEDSIGNAL */
  // lanes of ports at the mesh edge are left unread
  input [NUM_PORTS-1:0] li_valid_lk;
  input [NUM_PORTS*VC_W-1:0] li_vc_lk;
  input [NUM_PORTS-1:0] li_head_lk;
  input [NUM_PORTS-1:0] li_tail_lk;
  input [NUM_PORTS-1:0] li_epoch_lk;
  input [NUM_PORTS*NUM_PORTS-1:0] li_la_lk;
  input [NUM_PORTS*FLIT_W-1:0] li_flit_lk;
  /* verilator lint_on UNUSEDSIGNAL */

  // credits returned upstream by each input port, one pulse wire per VC
  output [NUM_PORTS*NUM_VC-1:0] rt_credit;

  // output registers driving the links (port 0 is the NI's ejection)
  output [NUM_PORTS-1:0] lo_valid_lk;
  output [NUM_PORTS*VC_W-1:0] lo_vc_lk;
  output [NUM_PORTS-1:0] lo_head_lk;
  output [NUM_PORTS-1:0] lo_tail_lk;
  output [NUM_PORTS-1:0] lo_epoch_lk;
  output [NUM_PORTS*NUM_PORTS-1:0] lo_la_lk;
  output [NUM_PORTS*FLIT_W-1:0] lo_flit_lk;

  // credits from downstream for each output port
  /* verilator lint_off UNUSEDSIGNAL */
  // lanes of ports at the mesh edge are left unread
  input [NUM_PORTS*NUM_VC-1:0] dn_credit;
  /* verilator lint_on UNUSEDSIGNAL */

  // configuration banks from the tile's bn_route_cfg
  /* verilator lint_off UNUSEDSIGNAL */
  // flits carry their own epoch, so the running epoch is only seen by the checker
  input rc_epoch;
  /* verilator lint_on UNUSEDSIGNAL */
  input [2*MODE_W-1:0] rc_mode;
  /* verilator lint_off UNUSEDSIGNAL */
  // tables of columns beyond the mesh edge are left unread
  input [2*DIRSET_W-1:0] rc_dir;
  /* verilator lint_on UNUSEDSIGNAL */
  input rc_link_en;

  // any flit anywhere in the router
  output rt_busy;

  // one pulse per flit leaving each output port (the output register's valid)
  output [NUM_PORTS-1:0] rt_trav;

  // no coverage: both functions set only localparams of the port generate loops
  /* verilator coverage_off */
  function [NUM_PORTS-1:0] ports_built;
    input integer node;
    integer port;
    begin
      for (port = 0; port < NUM_PORTS; port = port + 1) begin
        ports_built[port] = (port_exists(node, port) != 0);
      end
    end
  endfunction

  localparam [NUM_PORTS-1:0] PORT_EN = ports_built(NODE_ID);

  // table of the column behind port p: east, west, north and south have
  // their own, Up and Down share this column's table 0
  function integer next_table;
    input integer port;
    begin
      if ((port >= PORT_E) && (port <= PORT_S)) next_table = port;
      else next_table = 0;
    end
  endfunction
  /* verilator coverage_on */

  // input unit outputs
  wire [NUM_PORTS*NUM_VC-1:0] iu_front_valid_s2;
  wire [NUM_PORTS*NUM_VC*NUM_PORTS-1:0] iu_front_res_s2;
  wire [NUM_PORTS*NUM_VC-1:0] iu_front_head_s2;
  wire [NUM_PORTS*NUM_VC-1:0] iu_front_tail_s2;
  /* verilator lint_off UNUSEDSIGNAL */
  // traversal valid and VC are read by the bound checker only
  wire [NUM_PORTS-1:0] iu_st_valid_s3;
  wire [NUM_PORTS*VC_W-1:0] iu_st_vc_s3;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [NUM_PORTS-1:0] iu_st_head_s3;
  wire [NUM_PORTS-1:0] iu_st_tail_s3;
  wire [NUM_PORTS-1:0] iu_st_epoch_s3;
  wire [NUM_PORTS*FLIT_W-1:0] iu_st_flit_s3;
  wire [NUM_PORTS-1:0] iu_busy;

  // allocator outputs
  /* verilator lint_off UNUSEDSIGNAL */
  // grants of ports at the mesh edge stay low and are left unread, and a held
  // output VC always has its owner's flits in an input unit, so al_busy is not needed
  wire [NUM_PORTS-1:0] al_in_gnt_s2;
  wire [NUM_PORTS*VC_W-1:0] al_in_vc_s2;
  wire [NUM_PORTS*NUM_PORTS-1:0] al_in_ports_s2;
  wire [NUM_PORTS-1:0] al_out_gnt_s2;
  wire [NUM_PORTS*PORT_W-1:0] al_out_in_s2;
  wire [NUM_PORTS*VC_W-1:0] al_out_vc_s2;
  wire al_busy;
  /* verilator lint_on UNUSEDSIGNAL */

  // output unit outputs
  wire [NUM_PORTS*NUM_VC-1:0] ou_credit_ok_s2;
  wire [NUM_PORTS-1:0] ou_busy;

  // input units
  genvar port;
  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_input
      if (PORT_EN[port]) begin : g_unit
        wire link_en = ((port == PORT_U) || (port == PORT_D)) ? rc_link_en : 1'b1;

        bn_input_unit #(
            .PORT_ID(port)
        ) u_input (
            .clk(clk),
            .rst_n(rst_n),
            .rc_link_en(link_en),
            .li_valid_lk(li_valid_lk[port]),
            .li_vc_lk(li_vc_lk[port*VC_W+:VC_W]),
            .li_head_lk(li_head_lk[port]),
            .li_tail_lk(li_tail_lk[port]),
            .li_epoch_lk(li_epoch_lk[port]),
            .li_la_lk(li_la_lk[port*NUM_PORTS+:NUM_PORTS]),
            .li_flit_lk(li_flit_lk[port*FLIT_W+:FLIT_W]),
            .iu_credit(rt_credit[port*NUM_VC+:NUM_VC]),
            .iu_front_valid_s2(iu_front_valid_s2[port*NUM_VC+:NUM_VC]),
            .iu_front_res_s2(iu_front_res_s2[port*NUM_VC*NUM_PORTS+:NUM_VC*NUM_PORTS]),
            .iu_front_head_s2(iu_front_head_s2[port*NUM_VC+:NUM_VC]),
            .iu_front_tail_s2(iu_front_tail_s2[port*NUM_VC+:NUM_VC]),
            .al_in_gnt_s2(al_in_gnt_s2[port]),
            .al_in_vc_s2(al_in_vc_s2[port*VC_W+:VC_W]),
            .al_in_ports_s2(al_in_ports_s2[port*NUM_PORTS+:NUM_PORTS]),
            .iu_st_valid_s3(iu_st_valid_s3[port]),
            .iu_st_vc_s3(iu_st_vc_s3[port*VC_W+:VC_W]),
            .iu_st_head_s3(iu_st_head_s3[port]),
            .iu_st_tail_s3(iu_st_tail_s3[port]),
            .iu_st_epoch_s3(iu_st_epoch_s3[port]),
            .iu_st_flit_s3(iu_st_flit_s3[port*FLIT_W+:FLIT_W]),
            .iu_busy(iu_busy[port])
        );
      end else begin : g_edge
        assign rt_credit[port*NUM_VC+:NUM_VC] = {NUM_VC{1'b0}};
        assign iu_front_valid_s2[port*NUM_VC+:NUM_VC] = {NUM_VC{1'b0}};
        assign iu_front_res_s2[port*NUM_VC*NUM_PORTS+:NUM_VC*NUM_PORTS] =
            {(NUM_VC * NUM_PORTS) {1'b0}};
        assign iu_front_head_s2[port*NUM_VC+:NUM_VC] = {NUM_VC{1'b0}};
        assign iu_front_tail_s2[port*NUM_VC+:NUM_VC] = {NUM_VC{1'b0}};
        assign iu_st_valid_s3[port] = 1'b0;
        assign iu_st_vc_s3[port*VC_W+:VC_W] = {VC_W{1'b0}};
        assign iu_st_head_s3[port] = 1'b0;
        assign iu_st_tail_s3[port] = 1'b0;
        assign iu_st_epoch_s3[port] = 1'b0;
        assign iu_st_flit_s3[port*FLIT_W+:FLIT_W] = {FLIT_W{1'b0}};
        assign iu_busy[port] = 1'b0;
      end
    end
  endgenerate

  // allocator
  bn_alloc #(
      .PORT_EN(PORT_EN)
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

  // output units
  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_output
      if (PORT_EN[port]) begin : g_unit
        localparam integer NEXT_TABLE = next_table(port);
        wire link_en = ((port == PORT_U) || (port == PORT_D)) ? rc_link_en : 1'b1;

        bn_output_unit #(
            .MESH_X (MESH_X),
            .MESH_Y (MESH_Y),
            .MESH_Z (MESH_Z),
            .NODE_ID(NODE_ID),
            .PORT_ID(port)
        ) u_output (
            .clk(clk),
            .rst_n(rst_n),
            .rc_mode(rc_mode),
            .rc_dir_here({rc_dir[DIRSET_W+:DIRTAB_W], rc_dir[0+:DIRTAB_W]}),
            .rc_dir_next({
              rc_dir[DIRSET_W+NEXT_TABLE*DIRTAB_W+:DIRTAB_W], rc_dir[NEXT_TABLE*DIRTAB_W+:DIRTAB_W]
            }),
            .rc_link_en(link_en),
            .al_out_gnt_s2(al_out_gnt_s2[port]),
            .al_out_in_s2(al_out_in_s2[port*PORT_W+:PORT_W]),
            .al_out_vc_s2(al_out_vc_s2[port*VC_W+:VC_W]),
            .ou_credit_ok_s2(ou_credit_ok_s2[port*NUM_VC+:NUM_VC]),
            .iu_st_head_s3(iu_st_head_s3),
            .iu_st_tail_s3(iu_st_tail_s3),
            .iu_st_epoch_s3(iu_st_epoch_s3),
            .iu_st_flit_s3(iu_st_flit_s3),
            .dn_credit(dn_credit[port*NUM_VC+:NUM_VC]),
            .lo_valid_lk(lo_valid_lk[port]),
            .lo_vc_lk(lo_vc_lk[port*VC_W+:VC_W]),
            .lo_head_lk(lo_head_lk[port]),
            .lo_tail_lk(lo_tail_lk[port]),
            .lo_epoch_lk(lo_epoch_lk[port]),
            .lo_la_lk(lo_la_lk[port*NUM_PORTS+:NUM_PORTS]),
            .lo_flit_lk(lo_flit_lk[port*FLIT_W+:FLIT_W]),
            .ou_busy(ou_busy[port])
        );
      end else begin : g_edge
        assign ou_credit_ok_s2[port*NUM_VC+:NUM_VC] = {NUM_VC{1'b0}};
        assign lo_valid_lk[port] = 1'b0;
        assign lo_vc_lk[port*VC_W+:VC_W] = {VC_W{1'b0}};
        assign lo_head_lk[port] = 1'b0;
        assign lo_tail_lk[port] = 1'b0;
        assign lo_epoch_lk[port] = 1'b0;
        assign lo_la_lk[port*NUM_PORTS+:NUM_PORTS] = {NUM_PORTS{1'b0}};
        assign lo_flit_lk[port*FLIT_W+:FLIT_W] = {FLIT_W{1'b0}};
        assign ou_busy[port] = 1'b0;
      end
    end
  endgenerate

  assign rt_busy = (|iu_busy) | (|ou_busy);
  assign rt_trav = lo_valid_lk;

endmodule
