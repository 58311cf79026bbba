module tb_d2d_ctl_lanes
  import tb_d2d_ctl_pkg::*;
#(
    parameter int LANES = 184,
    parameter int LANE_GROUPS = 4,
    parameter int GROUP_SPARES = 2,
    parameter int GROUP_LANES = LANES / LANE_GROUPS,
    parameter int GROUP_LOGICAL = GROUP_LANES - GROUP_SPARES,
    parameter int FRAME_W = LANE_GROUPS * GROUP_LOGICAL
) (
    input logic clk,
    input logic rst_n,
    input logic lc_tx_frame,
    input logic [LANES-1:0] lc_tx_pat,
    input logic lc_map_load,
    input logic [LANES-1:0] lc_rx_map,
    input logic [LANES-1:0] lc_tx_map,
    input logic lc_rx_en,
    input logic [FRAME_W-1:0] frame_in,
    output logic [LANES-1:0] tx_lane,
    input logic [LANES-1:0] rx_lane,
    output logic [LANES-1:0] ln_rx_raw,
    output logic rx_good,
    output logic rx_bad,
    output logic [FRAME_W-1:0] rx_frame
);

  int tx_source[LANES];
  int rx_source[FRAME_W];
  logic [LANES-1:0] tx_physical;
  logic rx_crc_ok;

  // logical lane carried by each physical lane, or -1 for a lane that drives 0
  task automatic load_tx(input logic [LANES-1:0] failed);
    for (int group = 0; group < LANE_GROUPS; group++) begin
      int logical;
      logical = 0;
      for (int local_lane = 0; local_lane < GROUP_LANES; local_lane++) begin
        int lane;
        lane = group * GROUP_LANES + local_lane;
        if (failed[lane] || logical >= GROUP_LOGICAL) begin
          tx_source[lane] = -1;
        end else begin
          tx_source[lane] = group * GROUP_LOGICAL + logical;
          logical++;
        end
      end
    end
  endtask

  // physical lane read for each logical lane
  task automatic load_rx(input logic [LANES-1:0] failed);
    for (int group = 0; group < LANE_GROUPS; group++) begin
      int logical;
      logical = 0;
      for (int local_lane = 0; local_lane < GROUP_LANES; local_lane++) begin
        int lane;
        lane = group * GROUP_LANES + local_lane;
        if (!failed[lane] && logical < GROUP_LOGICAL) begin
          rx_source[group*GROUP_LOGICAL+logical] = lane;
          logical++;
        end
      end
    end
  endtask

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      tx_physical[lane] = (tx_source[lane] >= 0) ? frame_in[tx_source[lane]] : 1'b0;
    end
    for (int logical = 0; logical < FRAME_W; logical++) begin
      rx_frame[logical] = ln_rx_raw[rx_source[logical]];
    end
    rx_crc_ok = frame_crc(MAX_BITS'(rx_frame), FRAME_W) == rx_frame[15:0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_lane <= '0;
      ln_rx_raw <= '0;
      rx_good <= 1'b0;
      rx_bad <= 1'b0;
      load_tx('0);
      load_rx('0);
    end else begin
      tx_lane <= lc_tx_frame ? tx_physical : lc_tx_pat;
      ln_rx_raw <= rx_lane;
      rx_good <= lc_rx_en && rx_crc_ok;
      rx_bad <= lc_rx_en && !rx_crc_ok;
      if (lc_map_load) begin
        load_tx(lc_tx_map);
        load_rx(lc_rx_map);
      end
    end
  end

endmodule
