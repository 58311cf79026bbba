module bn_mc_planner_chk #(
    parameter int MESH_X  = 4,
    parameter int MESH_Y  = 4,
    parameter int MESH_Z  = 4,
    parameter int NODE_ID = 0,
    parameter int INFO_W  = 1
) (
    input logic clk,
    input logic rst_n,
    input logic pl_in_valid,
    input logic pl_in_ready,
    input logic [63:0] pl_in_mask,
    input logic pl_out_valid,
    input logic pl_out_ready,
    input logic [3:0] pl_out_copy,
    input logic [23:0] pl_out_contact,
    input logic [255:0] pl_out_share,
    input logic [INFO_W-1:0] pl_out_info,
    input logic [63:0] pl_mask_p3,
    input logic [1:0] pl_part_p3,
    input logic pl_busy
);

  localparam int NODES = MESH_X * MESH_Y * MESH_Z;
  localparam int COLS = MESH_X * MESH_Y;
  localparam int PARTS = 4;

  function automatic int part_of(int node, int geometry);
    int x;
    int y;
    x = node % MESH_X;
    y = (node / MESH_X) % MESH_Y;
    case (geometry)
      1: return (x >= MESH_X / 2) ? 1 : 0;
      2: return ((y >= MESH_Y / 2) ? 2 : 0) + ((x >= MESH_X / 2) ? 1 : 0);
      default: return 0;
    endcase
  endfunction

  // nodes of partition p on every tier
  function automatic logic [63:0] part_nodes(int p, int geometry);
    logic [63:0] nodes;
    nodes = '0;
    for (int n = 0; n < NODES; n++) nodes[n] = part_of(n, geometry) == p;
    return nodes;
  endfunction

  function automatic bit shares_ok(logic [255:0] share, logic [63:0] mask, int geometry);
    logic [63:0] seen;
    seen = '0;
    for (int p = 0; p < PARTS; p++) begin
      if ((share[p*64+:64] & ~part_nodes(p, geometry)) != '0) return 0;
      if ((share[p*64+:64] & seen) != '0) return 0;
      seen |= share[p*64+:64];
    end
    return seen == mask;
  endfunction

  function automatic bit contacts_ok(logic [3:0] copy, logic [23:0] contact, logic [255:0] share,
                                     int geometry);
    int node;
    for (int p = 0; p < PARTS; p++) begin
      if (!copy[p]) continue;
      node = int'(contact[p*6+:6]);
      if (node >= NODES || part_of(node, geometry) != p) return 0;
      if (part_of(NODE_ID, geometry) == p) begin
        if (node != NODE_ID) return 0;
      end else if (!share[p*64+node]) begin
        return 0;
      end
    end
    return 1;
  endfunction

  function automatic logic [3:0] nonempty(logic [255:0] share);
    logic [3:0] copy;
    for (int p = 0; p < PARTS; p++) copy[p] = share[p*64+:64] != '0;
    return copy;
  endfunction

  // multicasts always carry destinations inside the mesh
  a_in_mask :
  assert property (@(posedge clk) disable iff (!rst_n)
      pl_in_valid && pl_in_ready |-> pl_in_mask != '0 && (NODES >= 64 || (pl_in_mask >> NODES) == '0))
  else $error("bn_mc_planner_chk: node %0d took an empty or out-of-mesh mask", NODE_ID);

  // shares cut the mask into disjoint partition pieces
  a_shares :
  assert property (@(posedge clk) disable iff (!rst_n) pl_out_valid |-> shares_ok(
      pl_out_share, pl_mask_p3, int'(pl_part_p3)
  ))
  else
    $error(
        "bn_mc_planner_chk: node %0d shares do not partition mask %h", NODE_ID, $sampled(pl_mask_p3)
    );

  a_copies :
  assert property (@(posedge clk) disable iff (!rst_n) pl_out_valid |-> pl_out_copy == nonempty(
      pl_out_share
  ))
  else
    $error(
        "bn_mc_planner_chk: node %0d copy flags %b do not follow the shares",
        NODE_ID,
        $sampled(
            pl_out_copy
        )
    );

  a_contacts :
  assert property (@(posedge clk) disable iff (!rst_n) pl_out_valid |-> contacts_ok(
      pl_out_copy, pl_out_contact, pl_out_share, int'(pl_part_p3)
  ))
  else $error("bn_mc_planner_chk: node %0d contact outside its partition or share", NODE_ID);

  // output handshake
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      pl_out_valid && !pl_out_ready |=> pl_out_valid && $stable(
      pl_out_copy
  ) && $stable(
      pl_out_contact
  ) && $stable(
      pl_out_share
  ) && $stable(
      pl_out_info
  ))
  else $error("bn_mc_planner_chk: node %0d output changed while stalled", NODE_ID);

  a_busy :
  assert property (@(posedge clk) disable iff (!rst_n) pl_out_valid |-> pl_busy)
  else $error("bn_mc_planner_chk: node %0d holds a plan but is not busy", NODE_ID);

endmodule

bind bn_mc_planner bn_mc_planner_chk #(
    .MESH_X (MESH_X),
    .MESH_Y (MESH_Y),
    .MESH_Z (MESH_Z),
    .NODE_ID(NODE_ID),
    .INFO_W (INFO_W)
) u_bn_mc_planner_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .pl_in_valid   (pl_in_valid),
    .pl_in_ready   (pl_in_ready),
    .pl_in_mask    (pl_in_mask),
    .pl_out_valid  (pl_out_valid),
    .pl_out_ready  (pl_out_ready),
    .pl_out_copy   (pl_out_copy),
    .pl_out_contact(pl_out_contact),
    .pl_out_share  (pl_out_share),
    .pl_out_info   (pl_out_info),
    .pl_mask_p3    (pl_mask_p3),
    .pl_part_p3    (pl_part_p3),
    .pl_busy       (pl_busy)
);
