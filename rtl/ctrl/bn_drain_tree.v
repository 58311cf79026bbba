module bn_drain_tree (
    clk,
    rst_n,
    tl_flag,
    tl_rq_count,
    dr_flag,
    dr_rq_sum
);

  parameter MESH_X = 4;
  parameter MESH_Y = 4;
  parameter MESH_Z = 4;

  `include "bn_defs.vh"
  `include "bn_mesh.vh"
  `include "bn_sideband.vh"

  localparam RQ_SUM_W = 9;
  localparam GROUP = 8;
  localparam GROUPS = NODES / GROUP;
  localparam GROUP_SUM_W = RQ_CNT_W + 3;

  input clk;
  input rst_n;
  input [NODES-1:0] tl_flag;
  input [NODES*RQ_CNT_W-1:0] tl_rq_count;
  output dr_flag;
  output [RQ_SUM_W-1:0] dr_rq_sum;

  // first stage: OR and sum per group of eight tiles
  reg [GROUPS-1:0] dr_group_flag_q;
  reg [GROUPS*GROUP_SUM_W-1:0] dr_group_sum_q;
  reg [GROUPS*GROUP_SUM_W-1:0] dr_group_sum;
  reg [RQ_SUM_W-1:0] dr_total;

  integer group;
  integer member;

  always @(*) begin
    for (group = 0; group < GROUPS; group = group + 1) begin
      dr_group_sum[group*GROUP_SUM_W+:GROUP_SUM_W] = {GROUP_SUM_W{1'b0}};
      for (member = 0; member < GROUP; member = member + 1) begin
        dr_group_sum[group*GROUP_SUM_W+:GROUP_SUM_W] = dr_group_sum[group*GROUP_SUM_W+:GROUP_SUM_W] +
            {{(GROUP_SUM_W - RQ_CNT_W) {1'b0}}, tl_rq_count[(group*GROUP+member)*RQ_CNT_W+:RQ_CNT_W]};
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dr_group_flag_q <= {GROUPS{1'b0}};
      dr_group_sum_q  <= {GROUPS * GROUP_SUM_W{1'b0}};
    end else begin
      for (group = 0; group < GROUPS; group = group + 1) begin
        dr_group_flag_q[group] <= |tl_flag[group*GROUP+:GROUP];
      end
      dr_group_sum_q <= dr_group_sum;
    end
  end

  always @(*) begin
    dr_total = {RQ_SUM_W{1'b0}};
    for (group = 0; group < GROUPS; group = group + 1) begin
      dr_total = dr_total +
          {{(RQ_SUM_W - GROUP_SUM_W) {1'b0}}, dr_group_sum_q[group*GROUP_SUM_W+:GROUP_SUM_W]};
    end
  end

  // second stage across groups, then plain delay up to RD_STAGES
  reg dr_flag_q[0:RD_STAGES-2];
  reg [RQ_SUM_W-1:0] dr_sum_q[0:RD_STAGES-2];
  integer stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (stage = 0; stage < RD_STAGES - 1; stage = stage + 1) begin
        dr_flag_q[stage] <= 1'b0;
        dr_sum_q[stage]  <= {RQ_SUM_W{1'b0}};
      end
    end else begin
      dr_flag_q[0] <= |dr_group_flag_q;
      dr_sum_q[0]  <= dr_total;
      // no coverage: extra stages exist only when RD_STAGES is above 2, and it is 2
      /* verilator coverage_off */
      for (stage = 1; stage < RD_STAGES - 1; stage = stage + 1) begin
        dr_flag_q[stage] <= dr_flag_q[stage-1];
        dr_sum_q[stage]  <= dr_sum_q[stage-1];
      end
      /* verilator coverage_on */
    end
  end

  assign dr_flag   = dr_flag_q[RD_STAGES-2];
  assign dr_rq_sum = dr_sum_q[RD_STAGES-2];

endmodule
