module bn_home_tt_age (
    clk,
    rst_n,
    tt_alloc_vec,
    tt_ready_vec,
    tt_new_vec,
    tt_rsp_vec,
    tt_older,
    tt_ready_pick,
    tt_new_pick,
    tt_rsp_pick
);

  parameter TT_ENTRIES = 32;

  `include "bn_home_defs.vh"

  localparam PAIRS = (TT_ENTRIES * (TT_ENTRIES - 1)) >> 1;

  input clk;
  input rst_n;
  input [TT_ENTRIES-1:0] tt_alloc_vec;
  input [TT_ENTRIES-1:0] tt_ready_vec;
  input [TT_ENTRIES-1:0] tt_new_vec;
  input [TT_ENTRIES-1:0] tt_rsp_vec;

  // bit row * TT_ENTRIES + col: entry row is older than entry col
  output [TT_ENTRIES*TT_ENTRIES-1:0] tt_older;
  output [TT_ENTRIES-1:0] tt_ready_pick;
  output [TT_ENTRIES-1:0] tt_new_pick;
  output [TT_ENTRIES-1:0] tt_rsp_pick;

  wire [PAIRS-1:0] tt_pair_q;

  reg [TT_ENTRIES-1:0] tt_ready_pick_r;
  reg [TT_ENTRIES-1:0] tt_new_pick_r;
  reg [TT_ENTRIES-1:0] tt_rsp_pick_r;
  reg [TT_ENTRIES-1:0] tt_ahead;
  integer col;
  integer row;

  // One flop per pair (row < col) holds "row is older". A new entry is younger than every other,
  // which keeps the relation a total order over the live entries with one allocation per cycle.
  genvar pair_row;
  genvar pair_col;
  generate
    for (pair_row = 0; pair_row < TT_ENTRIES; pair_row = pair_row + 1) begin : g_row
      for (pair_col = 0; pair_col < TT_ENTRIES; pair_col = pair_col + 1) begin : g_col
        if (pair_row < pair_col) begin : g_pair
          localparam PAIR = ((pair_row * (2 * TT_ENTRIES - pair_row - 1)) >> 1) +
              pair_col - pair_row - 1;
          reg tt_older_q;

          always @(posedge clk or negedge rst_n) begin
            if (!rst_n) begin
              tt_older_q <= 1'b0;
            end else if (tt_alloc_vec[pair_row]) begin
              tt_older_q <= 1'b0;
            end else if (tt_alloc_vec[pair_col]) begin
              tt_older_q <= 1'b1;
            end
          end

          assign tt_pair_q[PAIR] = tt_older_q;
          assign tt_older[pair_row*TT_ENTRIES+pair_col] = tt_older_q;
        end else if (pair_row > pair_col) begin : g_mirror
          localparam MIRROR = ((pair_col * (2 * TT_ENTRIES - pair_col - 1)) >> 1) +
              pair_row - pair_col - 1;
          assign tt_older[pair_row*TT_ENTRIES+pair_col] = ~tt_pair_q[MIRROR];
        end else begin : g_self
          assign tt_older[pair_row*TT_ENTRIES+pair_col] = 1'b0;
        end
      end
    end
  endgenerate

  // oldest of each set, one-hot
  always @(*) begin
    for (col = 0; col < TT_ENTRIES; col = col + 1) begin
      for (row = 0; row < TT_ENTRIES; row = row + 1) begin
        tt_ahead[row] = tt_older[row*TT_ENTRIES+col];
      end
      tt_ready_pick_r[col] = tt_ready_vec[col] & ~|(tt_ready_vec & tt_ahead);
      tt_new_pick_r[col]   = tt_new_vec[col] & ~|(tt_new_vec & tt_ahead);
      tt_rsp_pick_r[col]   = tt_rsp_vec[col] & ~|(tt_rsp_vec & tt_ahead);
    end
  end

  assign tt_ready_pick = tt_ready_pick_r;
  assign tt_new_pick   = tt_new_pick_r;
  assign tt_rsp_pick   = tt_rsp_pick_r;

endmodule
