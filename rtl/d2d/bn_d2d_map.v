module bn_d2d_map (
    clk,
    rst_n,
    mp_start,
    mp_prbs_fail,
    mp_exclude,
    mp_thr,
    mp_done,
    mp_map,
    mp_added_thr,
    mp_spare_fail,
    mp_excess,
    mp_err_group,
    mp_group_full
);

  parameter FLIT_W = 128;
  parameter SEQ_W = 6;
  parameter LANES = 184;
  parameter LANE_GROUPS = 4;
  parameter GROUP_SPARES = 2;

  `include "bn_d2d_defs.vh"

  localparam GCNT_W = $clog2(GROUP_LANES + 1);
  localparam USED_W = $clog2(GROUP_SPARES + 2);
  localparam ROUND_W = $clog2(GROUP_SPARES + 2);
  localparam integer OVER = GROUP_SPARES + 1;
  localparam integer LAST_ROUND = GROUP_SPARES + 1;
  localparam [USED_W-1:0] USED_SPARES = GROUP_SPARES[USED_W-1:0];
  localparam [USED_W-1:0] USED_OVER = OVER[USED_W-1:0];
  localparam [GCNT_W-1:0] GCNT_SPARES = GROUP_SPARES[GCNT_W-1:0];
  localparam [ROUND_W-1:0] ROUND_COUNT = {ROUND_W{1'b0}};
  localparam [ROUND_W-1:0] ROUND_LAST = LAST_ROUND[ROUND_W-1:0];

  input clk;
  input rst_n;
  input mp_start;

  // failed and candidate lanes, sampled at mp_start
  input [LANES-1:0] mp_prbs_fail;
  input [LANES-1:0] mp_exclude;
  input [LANES-1:0] mp_thr;

  // result, valid from mp_done until the next start
  output mp_done;
  output [LANES-1:0] mp_map;
  output [LANES-1:0] mp_added_thr;
  output mp_spare_fail;
  output mp_excess;
  output [LGROUP_W-1:0] mp_err_group;
  output [LANE_GROUPS-1:0] mp_group_full;

  reg mp_busy_q;
  reg [ROUND_W-1:0] mp_round_q;
  reg [LANES-1:0] mp_map_q;
  reg [LANES-1:0] mp_cand_q;
  reg [LANES-1:0] mp_thr_q;
  reg [LANES-1:0] mp_added_q;
  reg [LANE_GROUPS*USED_W-1:0] mp_used_q;
  reg [LANE_GROUPS-1:0] mp_over_q;
  reg mp_done_q;
  reg mp_spare_fail_q;
  reg mp_excess_q;
  reg [LGROUP_W-1:0] mp_err_group_q;
  reg [LANE_GROUPS-1:0] mp_group_full_q;

  reg [LANE_GROUPS*GCNT_W-1:0] mp_fail_count;
  reg [LANE_GROUPS*USED_W-1:0] mp_used_count;
  reg [LANE_GROUPS-1:0] mp_over_count;
  reg [LANES-1:0] mp_pick;
  reg [LANE_GROUPS-1:0] mp_room;
  reg [LANE_GROUPS-1:0] mp_left;
  reg [LANE_GROUPS-1:0] mp_full;
  reg [LGROUP_W-1:0] mp_over_group;
  reg [LGROUP_W-1:0] mp_left_group;
  reg [GROUP_LANES-1:0] mp_group_cand;
  integer group_idx;
  integer lane_idx;

  assign mp_done = mp_done_q;
  assign mp_map = mp_map_q;
  assign mp_added_thr = mp_added_q;
  assign mp_spare_fail = mp_spare_fail_q;
  assign mp_excess = mp_excess_q;
  assign mp_err_group = mp_err_group_q;
  assign mp_group_full = mp_group_full_q;

  // PRBS failures per group, counted up to one above the spares
  always @* begin
    mp_fail_count = {LANE_GROUPS * GCNT_W{1'b0}};
    mp_used_count = {LANE_GROUPS * USED_W{1'b0}};
    mp_over_count = {LANE_GROUPS{1'b0}};
    for (group_idx = 0; group_idx < LANE_GROUPS; group_idx = group_idx + 1) begin
      for (lane_idx = 0; lane_idx < GROUP_LANES; lane_idx = lane_idx + 1) begin
        mp_fail_count[group_idx*GCNT_W+:GCNT_W] = mp_fail_count[group_idx*GCNT_W+:GCNT_W] +
            {{(GCNT_W - 1) {1'b0}}, mp_map_q[group_idx*GROUP_LANES+lane_idx]};
      end
      mp_over_count[group_idx] = (mp_fail_count[group_idx*GCNT_W+:GCNT_W] > GCNT_SPARES);
      mp_used_count[group_idx*USED_W+:USED_W] = mp_over_count[group_idx] ? USED_OVER :
          mp_fail_count[group_idx*GCNT_W+:USED_W];
    end
  end

  // lowest candidate of each group with room
  always @* begin
    mp_pick = {LANES{1'b0}};
    for (group_idx = 0; group_idx < LANE_GROUPS; group_idx = group_idx + 1) begin
      mp_group_cand = mp_cand_q[group_idx*GROUP_LANES+:GROUP_LANES];
      mp_room[group_idx] = (mp_used_q[group_idx*USED_W+:USED_W] < USED_SPARES);
      if (mp_room[group_idx]) begin
        mp_pick[group_idx*GROUP_LANES+:GROUP_LANES] = mp_group_cand & (~mp_group_cand + 1'b1);
      end
    end
  end

  // lowest group that failed or dropped a lane
  always @* begin
    mp_over_group = {LGROUP_W{1'b0}};
    mp_left_group = {LGROUP_W{1'b0}};
    for (group_idx = LANE_GROUPS - 1; group_idx >= 0; group_idx = group_idx - 1) begin
      mp_left[group_idx] = |mp_cand_q[group_idx*GROUP_LANES+:GROUP_LANES];
      mp_full[group_idx] = (mp_used_q[group_idx*USED_W+:USED_W] >= USED_SPARES);
      if (mp_over_q[group_idx]) mp_over_group = group_idx[LGROUP_W-1:0];
      if (mp_left[group_idx]) mp_left_group = group_idx[LGROUP_W-1:0];
    end
  end

  // rounds: count, one pick per spare, result
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mp_busy_q  <= 1'b0;
      mp_round_q <= ROUND_COUNT;
      mp_map_q   <= {LANES{1'b0}};
      mp_cand_q  <= {LANES{1'b0}};
      mp_thr_q   <= {LANES{1'b0}};
      mp_added_q <= {LANES{1'b0}};
      mp_used_q  <= {LANE_GROUPS * USED_W{1'b0}};
      mp_over_q  <= {LANE_GROUPS{1'b0}};
    end else if (mp_start) begin
      mp_busy_q  <= 1'b1;
      mp_round_q <= ROUND_COUNT;
      mp_map_q   <= mp_prbs_fail;
      mp_cand_q  <= (mp_exclude | mp_thr) & ~mp_prbs_fail;
      mp_thr_q   <= mp_thr;
      mp_added_q <= {LANES{1'b0}};
    end else if (mp_busy_q) begin
      mp_round_q <= mp_round_q + 1'b1;
      if (mp_round_q == ROUND_COUNT) begin
        mp_used_q <= mp_used_count;
        mp_over_q <= mp_over_count;
      end else if (mp_round_q == ROUND_LAST) begin
        mp_busy_q <= 1'b0;
      end else begin
        mp_map_q   <= mp_map_q | mp_pick;
        mp_cand_q  <= mp_cand_q & ~mp_pick;
        mp_added_q <= mp_added_q | (mp_pick & mp_thr_q);
        for (group_idx = 0; group_idx < LANE_GROUPS; group_idx = group_idx + 1) begin
          if (mp_room[group_idx] && (|mp_cand_q[group_idx*GROUP_LANES+:GROUP_LANES])) begin
            mp_used_q[group_idx*USED_W+:USED_W] <= mp_used_q[group_idx*USED_W+:USED_W] + 1'b1;
          end
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mp_done_q <= 1'b0;
      mp_spare_fail_q <= 1'b0;
      mp_excess_q <= 1'b0;
      mp_err_group_q <= {LGROUP_W{1'b0}};
      mp_group_full_q <= {LANE_GROUPS{1'b0}};
    end else begin
      mp_done_q <= mp_busy_q & ~mp_start & (mp_round_q == ROUND_LAST);
      if (mp_busy_q & ~mp_start & (mp_round_q == ROUND_LAST)) begin
        mp_spare_fail_q <= |mp_over_q;
        mp_excess_q <= |mp_left;
        mp_err_group_q <= (|mp_over_q) ? mp_over_group : mp_left_group;
        mp_group_full_q <= mp_full;
      end
    end
  end

endmodule
