module bn_d2d_lanes_chk #(
    parameter int FLIT_W = 128,
    parameter int SEQ_W = 6,
    parameter int LANES = 184,
    parameter int LANE_GROUPS = 4,
    parameter int GROUP_SPARES = 2,
    parameter int GROUP_LANES = LANES / LANE_GROUPS,
    parameter int FRAME_W = LANE_GROUPS * (GROUP_LANES - GROUP_SPARES),
    parameter int USED_LANES = LANE_GROUPS * GROUP_LANES
) (
    input logic clk,
    input logic rst_n,
    input logic lc_map_load,
    input logic [LANES-1:0] lc_rx_map,
    input logic [LANES-1:0] lc_tx_map,
    input logic [LANES-1:0] tx_lane,
    input logic [LANES-1:0] rx_lane,
    input logic [LANES-1:0] ln_rx_raw,
    input logic [FRAME_W*2-1:0] ln_rx_sel,
    input logic [USED_LANES*(GROUP_SPARES+1)-1:0] tx_pick
);

  logic reset_seen;

  bn_d2d_chk_start u_start (
      .clk    (clk),
      .rst_n  (rst_n),
      .started(reset_seen)
  );

  // maps in use, kept by the checker at each load
  logic [LANES-1:0] rx_map_used;
  logic [LANES-1:0] tx_map_used;

  function automatic bit within_spares(input logic [LANES-1:0] map);
    for (int group = 0; group < LANE_GROUPS; group++) begin
      int count = 0;
      for (int lane = group * GROUP_LANES; lane < (group + 1) * GROUP_LANES; lane++) begin
        count += int'(map[lane]);
      end
      if (count > GROUP_SPARES) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic int failed_below(input logic [LANES-1:0] map, input int lane);
    int count = 0;
    for (int other = lane - lane % GROUP_LANES; other < lane; other++) count += int'(map[other]);
    return count;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_map_used <= '0;
      tx_map_used <= '0;
    end else if (lc_map_load) begin
      rx_map_used <= lc_rx_map;
      tx_map_used <= lc_tx_map;
    end
  end

  a_map_within_spares :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) lc_map_load |-> within_spares(
      lc_rx_map
  ) && within_spares(
      lc_tx_map
  ))
  else $error("bn_d2d_lanes_chk: a map with more failed lanes in a group than spares");

  // Lane registers. They are cleared at a clock edge, the first one in reset.
  a_tx_zero_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> tx_lane == '0)
  else $error("bn_d2d_lanes_chk: TX lanes driven in reset");

  // lanes of the last cycle, judged from the second cycle after reset on
  logic [LANES-1:0] rx_lane_q;
  logic [1:0] live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_lane_q <= '0;
      live_q <= '0;
    end else begin
      rx_lane_q <= rx_lane;
      live_q <= {live_q[0], 1'b1};
    end
  end

  a_raw_follows :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) live_q[1] |-> ln_rx_raw == rx_lane_q)
  else $error("bn_d2d_lanes_chk: RX lane register is not the lanes of the last cycle");

  a_selects_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !$past(
      lc_map_load
  ) |-> $stable(
      ln_rx_sel
  ) && $stable(
      tx_pick
  ))
  else $error("bn_d2d_lanes_chk: selects changed without a map load");

  // receive selects
  genvar logical;
  generate
    for (logical = 0; logical < FRAME_W; logical++) begin : g_logical
      localparam int GROUP = logical / (GROUP_LANES - GROUP_SPARES);
      localparam int BASE = GROUP * GROUP_LANES + logical % (GROUP_LANES - GROUP_SPARES);

      logic [1:0] sel;
      int phys;
      assign sel  = ln_rx_sel[logical*2+:2];
      assign phys = BASE + int'(sel);

      a_rx_sel_range :
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) int'(sel) <= GROUP_SPARES)
      else $error("bn_d2d_lanes_chk: logical lane %0d select %0d", logical, $sampled(sel));

      a_rx_sel_map :
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !rx_map_used[phys] && failed_below(
          rx_map_used, phys
      ) == int'(sel))
      else
        $error(
            "bn_d2d_lanes_chk: logical lane %0d read from lane %0d against the map",
            logical,
            $sampled(
                phys
            )
        );
    end
  endgenerate

  // transmit picks
  genvar lane;
  generate
    for (lane = 0; lane < USED_LANES; lane++) begin : g_lane
      localparam int LOCAL = lane % GROUP_LANES;
      logic [GROUP_SPARES:0] pick;
      int shift;
      assign pick  = tx_pick[lane*(GROUP_SPARES+1)+:GROUP_SPARES+1];
      assign shift = failed_below(tx_map_used, lane);

      a_tx_pick_onehot :
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $onehot0(pick))
      else $error("bn_d2d_lanes_chk: lane %0d picks %b", lane, $sampled(pick));

      a_tx_pick_map :
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
        (tx_map_used[lane] || LOCAL - shift >= GROUP_LANES - GROUP_SPARES) ? pick == '0 :
            pick[shift])
      else $error("bn_d2d_lanes_chk: lane %0d pick %b against the map", lane, $sampled(pick));
    end
  endgenerate

  c_map_load :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) lc_map_load ##1 tx_map_used != '0);
  c_two_failed :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) ln_rx_sel[FRAME_W*2-1-:2] == 2'd2);

endmodule

bind bn_d2d_lanes bn_d2d_lanes_chk #(
    .FLIT_W      (FLIT_W),
    .SEQ_W       (SEQ_W),
    .LANES       (LANES),
    .LANE_GROUPS (LANE_GROUPS),
    .GROUP_SPARES(GROUP_SPARES)
) u_lanes_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .lc_map_load(lc_map_load),
    .lc_rx_map  (lc_rx_map),
    .lc_tx_map  (lc_tx_map),
    .tx_lane    (tx_lane),
    .rx_lane    (rx_lane),
    .ln_rx_raw  (ln_rx_raw),
    .ln_rx_sel  (ln_rx_sel),
    .tx_pick    (ln_tx_pick_all)
);
