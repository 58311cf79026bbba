module bn_mc_planner_cov #(
    parameter int MESH_X = 4,
    parameter int MESH_Y = 4,
    parameter int MESH_Z = 4
) (
    input logic clk,
    input logic rst_n,
    input logic [5:0] self_node,

    input logic pl_valid_p1,
    input logic pl_load_p2,
    input logic [4*MESH_Z*5-1:0] pl_count_p1,
    input logic [1:0] pl_part_p1,

    input logic pl_valid_p2,
    input logic pl_load_p3,
    input logic [4*MESH_Z-1:0] pl_tier_p2,
    input logic [63:0] pl_mask_p2,
    input logic [1:0] pl_part_p2
);

  localparam int COLS = MESH_X * MESH_Y;
  localparam int CNT_W = 5;

  int self_x;
  int self_y;
  int self_tier;

  assign self_x = self_node % MESH_X;
  assign self_y = (self_node / MESH_X) % MESH_Y;
  assign self_tier = self_node / COLS;

  // partition of a column: ONE, HALF by x, QUAD by x and y
  function automatic int part_of(int col, logic [1:0] part);
    int x;
    int y;
    x = col % MESH_X;
    y = col / MESH_X;
    case (part)
      2'd1: return (x >= MESH_X / 2) ? 1 : 0;
      2'd2: return ((y >= MESH_Y / 2) ? 2 : 0) + ((x >= MESH_X / 2) ? 1 : 0);
      default: return 0;
    endcase
  endfunction

  function automatic int distance(int a, int b);
    return (a > b) ? a - b : b - a;
  endfunction

  // tier ties in one partition other than the source's: bit 0 when the tied tiers lie at
  // different distances, bit 1 when two of them are equally near
  function automatic logic [1:0] tier_ties(int part, logic [4*MESH_Z*CNT_W-1:0] counts);
    int best;
    int count;
    int gap;
    int tied;
    int nearest;
    int nearest_count;
    int farthest;
    best = 0;
    tied = 0;
    nearest = MESH_Z;
    nearest_count = 0;
    farthest = 0;
    for (int tier = 0; tier < MESH_Z; tier++) begin
      count = int'(counts[(part*MESH_Z+tier)*CNT_W+:CNT_W]);
      if (count > best) best = count;
    end
    for (int tier = 0; tier < MESH_Z; tier++) begin
      count = int'(counts[(part*MESH_Z+tier)*CNT_W+:CNT_W]);
      gap   = distance(tier, self_tier);
      if (best > 0 && count == best) begin
        tied++;
        if (gap < nearest) begin
          nearest = gap;
          nearest_count = 1;
        end else if (gap == nearest) begin
          nearest_count++;
        end
        if (gap > farthest) farthest = gap;
      end
    end
    return {tied > 1 && nearest_count > 1, tied > 1 && farthest > nearest};
  endfunction

  // two or more columns at the least distance on the tier chosen for a partition
  function automatic logic contact_tied(int part, logic [MESH_Z-1:0] tier_sel, logic [63:0] mask,
                                        logic [1:0] geometry);
    int tier;
    int best;
    int best_count;
    int gap;
    tier = -1;
    best = MESH_X + MESH_Y;
    best_count = 0;
    for (int t = 0; t < MESH_Z; t++) begin
      if (tier_sel[t]) tier = t;
    end
    if (tier < 0) return 1'b0;
    for (int col = 0; col < COLS; col++) begin
      if (part_of(col, geometry) == part && mask[tier*COLS+col]) begin
        gap = distance(col % MESH_X, self_x) + distance(col / MESH_X, self_y);
        if (gap < best) begin
          best = gap;
          best_count = 1;
        end else if (gap == best) begin
          best_count++;
        end
      end
    end
    return best_count > 1;
  endfunction

  logic tie_by_distance;
  logic tie_by_lower_tier;
  logic contact_tie;

  int   source_part_p1;
  int   source_part_p2;

  assign source_part_p1 = part_of(self_node % COLS, pl_part_p1);
  assign source_part_p2 = part_of(self_node % COLS, pl_part_p2);

  always_comb begin
    tie_by_distance = 1'b0;
    tie_by_lower_tier = 1'b0;
    contact_tie = 1'b0;
    for (int part = 0; part < 4; part++) begin
      if (part != source_part_p1) begin
        if (tier_ties(part, pl_count_p1) & 2'b01) tie_by_distance = 1'b1;
        if (tier_ties(part, pl_count_p1) & 2'b10) tie_by_lower_tier = 1'b1;
      end
      if (part != source_part_p2) begin
        if (contact_tied(part, pl_tier_p2[part*MESH_Z+:MESH_Z], pl_mask_p2, pl_part_p2)) begin
          contact_tie = 1'b1;
        end
      end
    end
  end

  c_tier_tie_by_distance :
  cover property (@(posedge clk) disable iff (!rst_n) pl_valid_p1 && pl_load_p2 && tie_by_distance);
  c_tier_tie_by_lower_tier :
  cover property (@(posedge clk) disable iff (!rst_n)
    pl_valid_p1 && pl_load_p2 && tie_by_lower_tier);
  c_contact_distance_tie :
  cover property (@(posedge clk) disable iff (!rst_n) pl_valid_p2 && pl_load_p3 && contact_tie);

endmodule

bind bn_mc_planner bn_mc_planner_cov #(
    .MESH_X(MESH_X),
    .MESH_Y(MESH_Y),
    .MESH_Z(MESH_Z)
) u_bn_mc_planner_cov (
    .clk        (clk),
    .rst_n      (rst_n),
    .self_node  (SELF),
    .pl_valid_p1(pl_valid_p1),
    .pl_load_p2 (pl_load_p2),
    .pl_count_p1(pl_count_p1),
    .pl_part_p1 (pl_part_p1),
    .pl_valid_p2(pl_valid_p2),
    .pl_load_p3 (pl_load_p3),
    .pl_tier_p2 (pl_tier_p2),
    .pl_mask_p2 (pl_mask_p2),
    .pl_part_p2 (pl_part_p2)
);
