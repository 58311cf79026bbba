module bn_route_la (
    rl_mask,
    rl_dir,
    rl_la
);

  parameter MESH_X = 4;
  parameter MESH_Y = 4;
  parameter MESH_Z = 4;
  parameter NODE_ID = 0;

  `include "bn_defs.vh"
  `include "bn_mesh.vh"

  // routing mask, and the direction table of NODE_ID's column
  input [MASK_W-1:0] rl_mask;
  input [DIRTAB_W-1:0] rl_dir;

  // ports of router NODE_ID that some destination in the mask leaves through
  output [NUM_PORTS-1:0] rl_la;

  genvar port;
  generate
    for (port = 0; port < NUM_PORTS; port = port + 1) begin : g_port
      wire [MASK_W-1:0] port_set;

      bn_route_set #(
          .MESH_X (MESH_X),
          .MESH_Y (MESH_Y),
          .MESH_Z (MESH_Z),
          .NODE_ID(NODE_ID),
          .PORT_ID(port)
      ) u_set (
          .rs_dir(rl_dir),
          .rs_set(port_set)
      );

      assign rl_la[port] = |(rl_mask & port_set);
    end
  endgenerate

endmodule
