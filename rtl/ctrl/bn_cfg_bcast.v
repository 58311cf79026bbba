module bn_cfg_bcast (
    clk,
    rst_n,
    ct_stop,
    ct_load,
    ct_switch,
    ct_sweep,
    ct_mode,
    ct_part,
    ct_elev,
    bc_stop,
    bc_load,
    bc_switch,
    bc_sweep,
    bc_mode,
    bc_part,
    bc_elev
);

  parameter MESH_X = 4;
  parameter MESH_Y = 4;
  parameter MESH_Z = 4;

  `include "bn_defs.vh"
  `include "bn_mesh.vh"
  `include "bn_sideband.vh"

  localparam CMD_W = 4;
  localparam LANE_W = CMD_W + MODE_W + PART_W + ELEV_W;
  localparam [PART_W-1:0] RESET_PART = PART_QUAD;

  input clk;
  input rst_n;

  input ct_stop;
  input ct_load;
  input ct_switch;
  input ct_sweep;
  input [MODE_W-1:0] ct_mode;
  input [PART_W-1:0] ct_part;
  input [ELEV_W-1:0] ct_elev;

  // one lane per tile
  output [NODES-1:0] bc_stop;
  output [NODES-1:0] bc_load;
  output [NODES-1:0] bc_switch;
  output [NODES-1:0] bc_sweep;
  output [NODES*MODE_W-1:0] bc_mode;
  output [NODES*PART_W-1:0] bc_part;
  output [NODES*ELEV_W-1:0] bc_elev;

  // no coverage: the reset map is a localparam
  /* verilator coverage_off */
  function [ELEV_W-1:0] identity_elev;
    input integer unused;
    integer col;
    begin
      identity_elev = {ELEV_W{1'b0}};
      for (col = 0; col < COLS; col = col + 1) begin
        identity_elev[col*ELEV_ENTRY_W+:ELEV_ENTRY_W] = col[ELEV_ENTRY_W-1:0];
      end
    end
  endfunction
  /* verilator coverage_on */

  localparam [LANE_W-1:0] RESET_LANE = {identity_elev(0), RESET_PART, MODE_TREE, {CMD_W{1'b0}}};

  wire [LANE_W-1:0] bc_source = {ct_elev, ct_part, ct_mode, ct_sweep, ct_switch, ct_load, ct_stop};

  // every stage but the last is shared by the tiles of one tier, the last is per tile
  wire [MESH_Z*LANE_W-1:0] bc_tier;

  genvar tier;
  genvar node;
  generate
    for (tier = 0; tier < MESH_Z; tier = tier + 1) begin : g_tier
      if (BC_STAGES > 1) begin : g_shared
        reg [LANE_W-1:0] bc_tier_q[0:BC_STAGES-2];
        integer stage;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            for (stage = 0; stage < BC_STAGES - 1; stage = stage + 1) begin
              bc_tier_q[stage] <= RESET_LANE;
            end
          end else begin
            bc_tier_q[0] <= bc_source;
            // no coverage: extra stages exist only when BC_STAGES is above 2, and it is 2
            /* verilator coverage_off */
            for (stage = 1; stage < BC_STAGES - 1; stage = stage + 1) begin
              bc_tier_q[stage] <= bc_tier_q[stage-1];
            end
            /* verilator coverage_on */
          end
        end

        assign bc_tier[tier*LANE_W+:LANE_W] = bc_tier_q[BC_STAGES-2];
      end else begin : g_direct
        assign bc_tier[tier*LANE_W+:LANE_W] = bc_source;
      end
    end

    for (node = 0; node < NODES; node = node + 1) begin : g_node
      reg [LANE_W-1:0] bc_lane_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          bc_lane_q <= RESET_LANE;
        end else begin
          bc_lane_q <= bc_tier[node_tier(node)*LANE_W+:LANE_W];
        end
      end

      assign bc_stop[node] = bc_lane_q[0];
      assign bc_load[node] = bc_lane_q[1];
      assign bc_switch[node] = bc_lane_q[2];
      assign bc_sweep[node] = bc_lane_q[3];
      assign bc_mode[node*MODE_W+:MODE_W] = bc_lane_q[CMD_W+:MODE_W];
      assign bc_part[node*PART_W+:PART_W] = bc_lane_q[CMD_W+MODE_W+:PART_W];
      assign bc_elev[node*ELEV_W+:ELEV_W] = bc_lane_q[CMD_W+MODE_W+PART_W+:ELEV_W];
    end
  endgenerate

endmodule
