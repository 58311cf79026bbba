module bn_d2d_vote (
    clk,
    rst_n,
    ln_rx_raw,
    vt_valid,
    vt_bit
);

  parameter FLIT_W = 128;
  parameter SEQ_W = 6;
  parameter LANES = 184;
  parameter LANE_GROUPS = 4;
  parameter GROUP_SPARES = 2;

  `include "bn_d2d_defs.vh"

  localparam GCNT_W = $clog2(GROUP_LANES + 1);
  localparam ONES_W = $clog2(LANES + 1);
  localparam integer ONE_LIMIT = LANES - VOTE_DISSENT;
  localparam [ONES_W-1:0] ONES_HIGH = ONE_LIMIT[ONES_W-1:0];
  localparam [ONES_W-1:0] ONES_LOW = VOTE_DISSENT[ONES_W-1:0];

  input clk;
  input rst_n;
  input [LANES-1:0] ln_rx_raw;
  output vt_valid;
  output vt_bit;

  reg [LANE_GROUPS*GCNT_W-1:0] vt_group_ones_v1;
  reg vt_valid_v2;
  reg vt_bit_v2;

  reg [LANE_GROUPS*GCNT_W-1:0] vt_group_count;
  reg [ONES_W-1:0] vt_sum;
  integer group_idx;
  integer lane_idx;

  assign vt_valid = vt_valid_v2;
  assign vt_bit   = vt_bit_v2;

  // ones per group
  always @* begin
    vt_group_count = {LANE_GROUPS * GCNT_W{1'b0}};
    for (group_idx = 0; group_idx < LANE_GROUPS; group_idx = group_idx + 1) begin
      for (lane_idx = 0; lane_idx < GROUP_LANES; lane_idx = lane_idx + 1) begin
        vt_group_count[group_idx*GCNT_W+:GCNT_W] = vt_group_count[group_idx*GCNT_W+:GCNT_W] +
            {{(GCNT_W - 1) {1'b0}}, ln_rx_raw[group_idx*GROUP_LANES+lane_idx]};
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vt_group_ones_v1 <= {LANE_GROUPS * GCNT_W{1'b0}};
    end else begin
      vt_group_ones_v1 <= vt_group_count;
    end
  end

  // sum and dissent compare
  always @* begin
    vt_sum = {ONES_W{1'b0}};
    for (group_idx = 0; group_idx < LANE_GROUPS; group_idx = group_idx + 1) begin
      vt_sum = vt_sum + {{(ONES_W - GCNT_W) {1'b0}}, vt_group_ones_v1[group_idx*GCNT_W+:GCNT_W]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vt_valid_v2 <= 1'b0;
      vt_bit_v2   <= 1'b0;
    end else begin
      vt_valid_v2 <= (vt_sum >= ONES_HIGH) | (vt_sum <= ONES_LOW);
      vt_bit_v2   <= (vt_sum >= ONES_HIGH);
    end
  end

endmodule
