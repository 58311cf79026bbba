module bn_d2d_lanes (
    clk,
    rst_n,
    run,
    tx_frame_f1,
    lc_tx_frame,
    lc_tx_pat,
    lc_map_load,
    lc_rx_map,
    lc_tx_map,
    tx_lane,
    rx_lane,
    ln_rx_raw,
    ln_rx_frame,
    ln_rx_sel
);

  parameter FLIT_W = 128;
  parameter SEQ_W = 6;
  parameter LANES = 184;
  parameter LANE_GROUPS = 4;
  parameter GROUP_SPARES = 2;

  `include "bn_d2d_defs.vh"

  localparam USED_LANES = LANE_GROUPS * GROUP_LANES;
  localparam CAND_W = 1 << SEL_W;
  localparam PICK_W = GROUP_SPARES + 1;

  input clk;
  input rst_n;
  input run;

  // frame and training pattern
  input [FRAME_W-1:0] tx_frame_f1;
  input lc_tx_frame;
  input [LANES-1:0] lc_tx_pat;

  // failed-lane maps, taken into the selects on lc_map_load
  input lc_map_load;
  input [LANES-1:0] lc_rx_map;
  input [LANES-1:0] lc_tx_map;

  // bond
  output [LANES-1:0] tx_lane;
  input [LANES-1:0] rx_lane;

  // receive side
  output [LANES-1:0] ln_rx_raw;
  output [FRAME_W-1:0] ln_rx_frame;
  output [FRAME_W*SEL_W-1:0] ln_rx_sel;

  function [SEL_W-1:0] count_ones;
    input [GROUP_SPARES-1:0] bits;
    integer index;
    begin
      count_ones = {SEL_W{1'b0}};
      for (index = 0; index < GROUP_SPARES; index = index + 1) begin
        count_ones = count_ones + {{(SEL_W - 1) {1'b0}}, bits[index]};
      end
    end
  endfunction

  // bit x set when any bit at or below x is set, in log2(GROUP_LANES) levels
  function [GROUP_LANES-1:0] prefix_or;
    input [GROUP_LANES-1:0] bits;
    integer shift;
    begin
      prefix_or = bits;
      for (shift = 1; shift < GROUP_LANES; shift = shift * 2) begin
        prefix_or = prefix_or | (prefix_or << shift);
      end
    end
  endfunction

  reg [LANES-1:0] ln_rx_raw_q;
  wire [USED_LANES*PICK_W-1:0] ln_tx_pick_all;

  genvar group;
  genvar spare;
  genvar lane;
  generate
    for (group = 0; group < LANE_GROUPS; group = group + 1) begin : g_group
      localparam PHYS_BASE = group * GROUP_LANES;
      localparam LOGICAL_BASE = group * GROUP_LOGICAL;

      // bit x of level s set when more than s failed lanes lie at or below lane x
      wire [GROUP_SPARES*GROUP_LANES-1:0] ln_tx_over;
      wire [GROUP_SPARES*GROUP_LANES-1:0] ln_rx_over;

      for (spare = 0; spare < GROUP_SPARES; spare = spare + 1) begin : g_spare
        localparam LO = spare * GROUP_LANES;

        if (spare == 0) begin : g_first
          assign ln_tx_over[LO+:GROUP_LANES] = prefix_or(lc_tx_map[PHYS_BASE+:GROUP_LANES]);
          assign ln_rx_over[LO+:GROUP_LANES] = prefix_or(lc_rx_map[PHYS_BASE+:GROUP_LANES]);
        end else begin : g_next
          assign ln_tx_over[LO+:GROUP_LANES] = prefix_or(
              lc_tx_map[PHYS_BASE+:GROUP_LANES] & (ln_tx_over[LO-GROUP_LANES+:GROUP_LANES] << 1)
          );
          assign ln_rx_over[LO+:GROUP_LANES] = prefix_or(
              lc_rx_map[PHYS_BASE+:GROUP_LANES] & (ln_rx_over[LO-GROUP_LANES+:GROUP_LANES] << 1)
          );
        end
      end

      // physical lanes
      for (lane = 0; lane < GROUP_LANES; lane = lane + 1) begin : g_phys
        localparam PHYS = PHYS_BASE + lane;
        localparam [PICK_W-1:0] PICK_RESET = (lane < GROUP_LOGICAL) ? 1 : 0;

        reg [PICK_W-1:0] ln_tx_pick_q;
        reg ln_tx_lane_q;
        wire [GROUP_SPARES-1:0] ln_below_bits;
        wire [SEL_W-1:0] ln_tx_shift;
        wire ln_tx_failed;
        wire [PICK_W-1:0] ln_tx_pick;
        wire [PICK_W-1:0] ln_tx_cand;

        // a lane is shifted by the failures below it, and off when it is one of them
        for (spare = 0; spare < GROUP_SPARES; spare = spare + 1) begin : g_below
          if (lane == 0) begin : g_bottom
            assign ln_below_bits[spare] = 1'b0;
          end else begin : g_above
            assign ln_below_bits[spare] = ln_tx_over[spare*GROUP_LANES+lane-1];
          end
        end

        assign ln_tx_shift  = count_ones(ln_below_bits);
        assign ln_tx_failed = lc_tx_map[PHYS];

        // The select is kept one-hot, so that the frame bit passes one AND-OR gate. A lane with no
        // logical lane to carry keeps no pick.
        for (spare = 0; spare < PICK_W; spare = spare + 1) begin : g_pick
          if (lane - spare >= 0 && lane - spare < GROUP_LOGICAL) begin : g_bit
            assign ln_tx_cand[spare] = tx_frame_f1[LOGICAL_BASE+lane-spare];
            assign ln_tx_pick[spare] = !ln_tx_failed && ln_tx_shift == spare;
          end else begin : g_none
            assign ln_tx_cand[spare] = 1'b0;
            assign ln_tx_pick[spare] = 1'b0;
          end
        end

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            ln_tx_pick_q <= PICK_RESET;
          end else if (lc_map_load) begin
            ln_tx_pick_q <= ln_tx_pick;
          end
        end

        assign ln_tx_pick_all[PHYS*PICK_W+:PICK_W] = ln_tx_pick_q;

        // 3:1 multiplexer over logical lanes lane, lane-1 and lane-2. The lane register has no
        // asynchronous clear: it is cleared at the edge after the reset asserts, so that the far
        // die never samples a clear in flight.
        always @(posedge clk) begin
          if (!run) begin
            ln_tx_lane_q <= 1'b0;
          end else if (lc_tx_frame) begin
            ln_tx_lane_q <= |(ln_tx_cand & ln_tx_pick_all[PHYS*PICK_W+:PICK_W]);
          end else begin
            ln_tx_lane_q <= lc_tx_pat[PHYS];
          end
        end

        assign tx_lane[PHYS] = ln_tx_lane_q;
      end

      // logical lanes
      for (lane = 0; lane < GROUP_LOGICAL; lane = lane + 1) begin : g_logical
        localparam LOGICAL = LOGICAL_BASE + lane;

        reg [SEL_W-1:0] ln_rx_sel_q;
        reg [GROUP_SPARES-1:0] ln_at_bits;
        wire [CAND_W-1:0] ln_rx_cand;
        integer index;

        // logical lane i moves past failure s when that failure is at or below lane i + s
        always @(*) begin
          for (index = 0; index < GROUP_SPARES; index = index + 1) begin
            ln_at_bits[index] = ln_rx_over[index*GROUP_LANES+lane+index];
          end
        end

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            ln_rx_sel_q <= {SEL_W{1'b0}};
          end else if (lc_map_load) begin
            ln_rx_sel_q <= count_ones(ln_at_bits);
          end
        end

        // 3:1 multiplexer over physical lanes lane, lane+1 and lane+2
        for (spare = 0; spare < CAND_W; spare = spare + 1) begin : g_cand
          if (spare <= GROUP_SPARES) begin : g_bit
            assign ln_rx_cand[spare] = ln_rx_raw_q[PHYS_BASE+lane+spare];
          end else begin : g_none
            assign ln_rx_cand[spare] = 1'b0;
          end
        end

        assign ln_rx_frame[LOGICAL] = ln_rx_cand[ln_rx_sel_q];
        assign ln_rx_sel[LOGICAL*SEL_W+:SEL_W] = ln_rx_sel_q;
      end
    end

    if (USED_LANES != LANES) begin : g_uneven
      // stops elaboration: every lane must belong to a group
      bn_d2d_lanes_not_a_multiple_of_lane_groups u_uneven ();
    end
  endgenerate

  // receive lane register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ln_rx_raw_q <= {LANES{1'b0}};
    end else begin
      ln_rx_raw_q <= rx_lane;
    end
  end

  assign ln_rx_raw = ln_rx_raw_q;

endmodule
