module bn_route_set (
    rs_dir,
    rs_set
);

  parameter MESH_X = 4;
  parameter MESH_Y = 4;
  parameter MESH_Z = 4;
  parameter NODE_ID = 0;
  parameter PORT_ID = 0;

  `include "bn_defs.vh"
  `include "bn_mesh.vh"

  // direction table of NODE_ID's column
  /* verilator lint_off UNUSEDSIGNAL */
  // the Local set and sets of ports at the mesh edge never read the table
  input [DIRTAB_W-1:0] rs_dir;
  /* verilator lint_on UNUSEDSIGNAL */

  // destinations that leave router NODE_ID through port PORT_ID
  output [MASK_W-1:0] rs_set;

  // same-tier route: X first, then Y
  // no coverage: called only with NODE_ID and a genvar, so fixed at elaboration
  /* verilator coverage_off */
  function [PORT_W-1:0] xy_port;
    input integer from;
    input integer to;
    begin
      if (node_x(to) > node_x(from)) xy_port = PORT_E;
      else if (node_x(to) < node_x(from)) xy_port = PORT_W_;
      else if (node_y(to) > node_y(from)) xy_port = PORT_N;
      else if (node_y(to) < node_y(from)) xy_port = PORT_S;
      else xy_port = PORT_L;
    end
  endfunction
  /* verilator coverage_on */

  localparam integer HERE_TIER = node_tier(NODE_ID);
  localparam integer PORT_NUM = PORT_ID;
  localparam [PORT_W-1:0] PORT_SEL = PORT_NUM[PORT_W-1:0];
  localparam [DIR_W-1:0] PORT_DIR = PORT_NUM[DIR_W-1:0];
  localparam IS_LOCAL = (PORT_SEL == PORT_L);
  localparam IS_UP = (PORT_SEL == PORT_U);
  localparam IS_VERTICAL = IS_UP || (PORT_SEL == PORT_D);
  localparam IS_HORIZONTAL = (PORT_SEL >= PORT_E) && (PORT_SEL <= PORT_S);

  genvar dest;
  generate
    for (dest = 0; dest < MASK_W; dest = dest + 1) begin : g_dest
      if (dest >= NODES || port_exists(NODE_ID, PORT_ID) == 0) begin : g_none
        assign rs_set[dest] = 1'b0;
      end else if (dest == NODE_ID) begin : g_local
        assign rs_set[dest] = IS_LOCAL;
      end else if (node_tier(dest) == HERE_TIER) begin : g_tier
        assign rs_set[dest] = (xy_port(NODE_ID, dest) == PORT_SEL);
      end else if (IS_HORIZONTAL) begin : g_toward
        assign rs_set[dest] = (rs_dir[node_col(dest)*DIR_W+:DIR_W] == PORT_DIR);
      end else if (IS_VERTICAL && ((node_tier(dest) > HERE_TIER) == IS_UP)) begin : g_lift
        assign rs_set[dest] = (rs_dir[node_col(dest)*DIR_W+:DIR_W] == DIR_Z);
      end else begin : g_other
        assign rs_set[dest] = 1'b0;
      end
    end
  endgenerate

endmodule
