module bn_mc_planner (
    clk,
    rst_n,
    pl_in_valid,
    pl_in_ready,
    pl_in_mask,
    pl_in_part,
    pl_in_info,
    pl_out_valid,
    pl_out_ready,
    pl_out_copy,
    pl_out_contact,
    pl_out_share,
    pl_out_info,
    pl_busy
);

  parameter MESH_X = 4;
  parameter MESH_Y = 4;
  parameter MESH_Z = 4;
  parameter NODE_ID = 0;
  parameter INFO_W = 1;

  `include "bn_defs.vh"
  `include "bn_mesh.vh"

  input clk;
  input rst_n;

  // one multicast in, mask already cut to the mesh
  input pl_in_valid;
  output pl_in_ready;
  input [MASK_W-1:0] pl_in_mask;
  input [PART_W-1:0] pl_in_part;
  input [INFO_W-1:0] pl_in_info;

  // one phase-1 copy per partition with destinations
  output pl_out_valid;
  input pl_out_ready;
  output [MAX_PARTS-1:0] pl_out_copy;
  output [MAX_PARTS*NODE_W-1:0] pl_out_contact;
  output [MAX_PARTS*MASK_W-1:0] pl_out_share;
  output [INFO_W-1:0] pl_out_info;

  output pl_busy;

  localparam CNT_W = 5;
  localparam SRC_COL = node_col(NODE_ID);
  localparam SRC_X = node_x(NODE_ID);
  localparam SRC_Y = node_y(NODE_ID);
  localparam SRC_TIER = node_tier(NODE_ID);
  localparam integer NODE_NUM = NODE_ID;
  localparam [NODE_W-1:0] SELF = NODE_NUM[NODE_W-1:0];
  localparam [MESH_Z-1:0] SRC_TIER_SEL = 1 << SRC_TIER;
  localparam integer GEOM_ONE = {{(32 - PART_W) {1'b0}}, PART_ONE};
  localparam integer GEOM_HALF = {{(32 - PART_W) {1'b0}}, PART_HALF};
  localparam integer GEOM_QUAD = {{(32 - PART_W) {1'b0}}, PART_QUAD};
  localparam integer SRC_HALF = col_part(SRC_COL, GEOM_HALF);
  localparam integer SRC_QUAD = col_part(SRC_COL, GEOM_QUAD);
  localparam [PART_W-1:0] SRC_PART_HALF = SRC_HALF[PART_W-1:0];
  localparam [PART_W-1:0] SRC_PART_QUAD = SRC_QUAD[PART_W-1:0];

  // columns of each partition, one table per geometry
  // no coverage: the partition tables are localparams
  /* verilator coverage_off */
  function [MAX_PARTS*MAX_COLS-1:0] part_table;
    input integer part_mode;
    integer p;
    integer c;
    begin
      part_table = {MAX_PARTS * MAX_COLS{1'b0}};
      for (p = 0; p < MAX_PARTS; p = p + 1) begin
        for (c = 0; c < COLS; c = c + 1) begin
          if (col_part(c, part_mode) == p) part_table[p*MAX_COLS+c] = 1'b1;
        end
      end
    end
  endfunction
  /* verilator coverage_on */

  localparam [MAX_PARTS*MAX_COLS-1:0] COLS_ONE = part_table(GEOM_ONE);
  localparam [MAX_PARTS*MAX_COLS-1:0] COLS_HALF = part_table(GEOM_HALF);
  localparam [MAX_PARTS*MAX_COLS-1:0] COLS_QUAD = part_table(GEOM_QUAD);

  function [COLS-1:0] part_cols;
    input [PART_W-1:0] part;
    input integer p;
    begin
      case (part)
        PART_HALF: part_cols = COLS_HALF[p*MAX_COLS+:COLS];
        PART_QUAD: part_cols = COLS_QUAD[p*MAX_COLS+:COLS];
        default:   part_cols = COLS_ONE[p*MAX_COLS+:COLS];
      endcase
    end
  endfunction

  function [PART_W-1:0] src_part;
    input [PART_W-1:0] part;
    begin
      case (part)
        PART_HALF: src_part = SRC_PART_HALF;
        PART_QUAD: src_part = SRC_PART_QUAD;
        default:   src_part = PART_ONE;
      endcase
    end
  endfunction

  // no coverage: these three set only generate conditions and the localparam column order of
  // each contact candidate
  /* verilator coverage_off */

  // equal distance goes to the lower tier
  function integer tier_rank;
    input integer t;
    begin
      if (t >= SRC_TIER) tier_rank = 2 * (t - SRC_TIER);
      else tier_rank = 2 * (SRC_TIER - t) - 1;
    end
  endfunction

  function integer col_distance;
    input integer c;
    integer dx;
    integer dy;
    begin
      dx = (c % MESH_X) - SRC_X;
      dy = (c / MESH_X) - SRC_Y;
      col_distance = (dx < 0 ? -dx : dx) + (dy < 0 ? -dy : dy);
    end
  endfunction

  // columns that win over column c: nearer, or as near with a lower ID
  function [MAX_COLS-1:0] closer_cols;
    input integer c;
    integer k;
    begin
      closer_cols = {MAX_COLS{1'b0}};
      for (k = 0; k < COLS; k = k + 1) begin
        if (col_distance(k) < col_distance(c) || (col_distance(k) == col_distance(c) && k < c))
          closer_cols[k] = 1'b1;
      end
    end
  endfunction
  /* verilator coverage_on */

  function [CNT_W-1:0] count_ones;
    input [COLS-1:0] bits;
    integer g;
    reg [CNT_W-1:0] group;
    begin
      count_ones = {CNT_W{1'b0}};
      for (g = 0; g < COLS / 4; g = g + 1) begin
        group = {{(CNT_W - 1) {1'b0}}, bits[4*g]} + {{(CNT_W - 1) {1'b0}}, bits[4*g+1]} +
            {{(CNT_W - 1) {1'b0}}, bits[4*g+2]} + {{(CNT_W - 1) {1'b0}}, bits[4*g+3]};
        count_ones = count_ones + group;
      end
    end
  endfunction

  function [COLS-1:0] fold_tiers;
    input [MASK_W-1:0] mask;
    input [MESH_Z-1:0] tiers;
    integer t;
    begin
      fold_tiers = {COLS{1'b0}};
      for (t = 0; t < MESH_Z; t = t + 1) begin
        if (tiers[t]) fold_tiers = fold_tiers | mask[t*COLS+:COLS];
      end
    end
  endfunction

  function [MASK_W-1:0] spread_tiers;
    input [COLS-1:0] cols;
    integer t;
    begin
      spread_tiers = {MASK_W{1'b0}};
      for (t = 0; t < MESH_Z; t = t + 1) spread_tiers[t*COLS+:COLS] = cols;
    end
  endfunction

  function [COL_W-1:0] encode_col;
    input [COLS-1:0] onehot;
    integer c;
    begin
      encode_col = {COL_W{1'b0}};
      for (c = 0; c < COLS; c = c + 1) begin
        if (onehot[c]) encode_col = encode_col | c[COL_W-1:0];
      end
    end
  endfunction

  function [Z_W-1:0] encode_tier;
    input [MESH_Z-1:0] onehot;
    integer t;
    begin
      encode_tier = {Z_W{1'b0}};
      for (t = 0; t < MESH_Z; t = t + 1) begin
        if (onehot[t]) encode_tier = encode_tier | t[Z_W-1:0];
      end
    end
  endfunction

  // pipeline handshake
  reg  pl_valid_p1;
  reg  pl_valid_p2;
  reg  pl_valid_p3;
  wire pl_load_p3 = ~pl_valid_p3 | pl_out_ready;
  wire pl_load_p2 = ~pl_valid_p2 | pl_load_p3;
  wire pl_load_p1 = ~pl_valid_p1 | pl_load_p2;

  assign pl_in_ready = pl_load_p1;
  assign pl_busy = pl_valid_p1 | pl_valid_p2 | pl_valid_p3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pl_valid_p1 <= 1'b0;
      pl_valid_p2 <= 1'b0;
      pl_valid_p3 <= 1'b0;
    end else begin
      if (pl_load_p1) pl_valid_p1 <= pl_in_valid;
      if (pl_load_p2) pl_valid_p2 <= pl_valid_p1;
      if (pl_load_p3) pl_valid_p3 <= pl_valid_p2;
    end
  end

  // stage 1: destinations per partition and tier
  wire [MAX_PARTS*MESH_Z*CNT_W-1:0] pl_count;
  reg [MAX_PARTS*MESH_Z*CNT_W-1:0] pl_count_p1;
  reg [MASK_W-1:0] pl_mask_p1;
  reg [PART_W-1:0] pl_part_p1;
  reg [INFO_W-1:0] pl_info_p1;

  genvar p;
  genvar t;
  genvar u;
  genvar c;
  generate
    for (p = 0; p < MAX_PARTS; p = p + 1) begin : g_count
      for (t = 0; t < MESH_Z; t = t + 1) begin : g_tier
        assign pl_count[(p*MESH_Z+t)*CNT_W+:CNT_W] = count_ones(
            pl_in_mask[t*COLS+:COLS] & part_cols(pl_in_part, p)
        );
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (pl_load_p1 && pl_in_valid) begin
      pl_count_p1 <= pl_count;
      pl_mask_p1  <= pl_in_mask;
      pl_part_p1  <= pl_in_part;
      pl_info_p1  <= pl_in_info;
    end
  end

  // stage 2: tier per partition
  wire [MAX_PARTS*MESH_Z-1:0] pl_best;
  wire [MAX_PARTS*MESH_Z-1:0] pl_tier;
  reg [MAX_PARTS*MESH_Z-1:0] pl_tier_p2;
  reg [MASK_W-1:0] pl_mask_p2;
  reg [PART_W-1:0] pl_part_p2;
  reg [INFO_W-1:0] pl_info_p2;

  generate
    for (p = 0; p < MAX_PARTS; p = p + 1) begin : g_pick_tier
      for (t = 0; t < MESH_Z; t = t + 1) begin : g_tier
        wire [MESH_Z-1:0] beats;
        wire [ CNT_W-1:0] own = pl_count_p1[(p*MESH_Z+t)*CNT_W+:CNT_W];
        for (u = 0; u < MESH_Z; u = u + 1) begin : g_other
          if (u == t) begin : g_self
            assign beats[u] = 1'b1;
          end else if (tier_rank(t) < tier_rank(u)) begin : g_preferred
            assign beats[u] = own >= pl_count_p1[(p*MESH_Z+u)*CNT_W+:CNT_W];
          end else begin : g_behind
            assign beats[u] = own > pl_count_p1[(p*MESH_Z+u)*CNT_W+:CNT_W];
          end
        end
        assign pl_best[p*MESH_Z+t] = &beats;
      end
      assign pl_tier[p*MESH_Z+:MESH_Z] = (src_part(
          pl_part_p1
      ) == p) ? SRC_TIER_SEL : pl_best[p*MESH_Z+:MESH_Z];
    end
  endgenerate

  always @(posedge clk) begin
    if (pl_load_p2 && pl_valid_p1) begin
      pl_tier_p2 <= pl_tier;
      pl_mask_p2 <= pl_mask_p1;
      pl_part_p2 <= pl_part_p1;
      pl_info_p2 <= pl_info_p1;
    end
  end

  // stage 3: contact per partition, nearest column on the chosen tier
  wire [MAX_PARTS-1:0] pl_copy;
  wire [MAX_PARTS*NODE_W-1:0] pl_contact;
  reg [MAX_PARTS-1:0] pl_copy_p3;
  reg [MAX_PARTS*NODE_W-1:0] pl_contact_p3;
  reg [MASK_W-1:0] pl_mask_p3;
  reg [PART_W-1:0] pl_part_p3;
  reg [INFO_W-1:0] pl_info_p3;

  generate
    for (p = 0; p < MAX_PARTS; p = p + 1) begin : g_pick_contact
      wire [MESH_Z-1:0] tier_sel = pl_tier_p2[p*MESH_Z+:MESH_Z];
      wire [  COLS-1:0] cols = part_cols(pl_part_p2, p);
      wire [  COLS-1:0] cand = fold_tiers(pl_mask_p2, tier_sel) & cols;
      wire [  COLS-1:0] win;
      reg  [NODE_W-1:0] node;
      for (c = 0; c < COLS; c = c + 1) begin : g_col
        localparam [MAX_COLS-1:0] CLOSER = closer_cols(c);
        assign win[c] = cand[c] & ~|(cand & CLOSER[COLS-1:0]);
      end
      always @* begin
        node = {NODE_W{1'b0}};
        node[COL_W+:Z_W] = encode_tier(tier_sel);
        node[0+:COL_W] = encode_col(win);
      end
      assign pl_copy[p] = |(fold_tiers(pl_mask_p2, {MESH_Z{1'b1}}) & cols);
      assign pl_contact[p*NODE_W+:NODE_W] = (src_part(pl_part_p2) == p) ? SELF : node;
      assign pl_out_share[p*MASK_W+:MASK_W] = pl_mask_p3 & spread_tiers(part_cols(pl_part_p3, p));
    end
  endgenerate

  always @(posedge clk) begin
    if (pl_load_p3 && pl_valid_p2) begin
      pl_copy_p3 <= pl_copy;
      pl_contact_p3 <= pl_contact;
      pl_mask_p3 <= pl_mask_p2;
      pl_part_p3 <= pl_part_p2;
      pl_info_p3 <= pl_info_p2;
    end
  end

  assign pl_out_valid = pl_valid_p3;
  assign pl_out_copy = pl_copy_p3;
  assign pl_out_contact = pl_contact_p3;
  assign pl_out_info = pl_info_p3;

endmodule
