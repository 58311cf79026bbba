module bn_home_tt_line (
    clk,
    rst_n,
    tt_alloc_vec,
    tt_alloc_addr,
    tt_addr_all,
    tt_older,
    tt_active_vec,
    tt_waiting_vec,
    tt_release_vec,
    tt_hold_release_vec,
    tt_blocked,
    tt_blocker_all,
    tt_blocker_release,
    tt_set_release
);

  parameter SET_W = 8;
  parameter TT_ENTRIES = 32;

  `include "bn_defs.vh"
  `include "bn_home_defs.vh"

  localparam PAIRS = (TT_ENTRIES * (TT_ENTRIES - 1)) >> 1;

  input clk;
  input rst_n;
  input [TT_ENTRIES-1:0] tt_alloc_vec;
  input [ADDR_W-1:0] tt_alloc_addr;
  input [TT_ENTRIES*ADDR_W-1:0] tt_addr_all;
  input [TT_ENTRIES*TT_ENTRIES-1:0] tt_older;
  input [TT_ENTRIES-1:0] tt_active_vec;
  input [TT_ENTRIES-1:0] tt_waiting_vec;
  input [TT_ENTRIES-1:0] tt_release_vec;
  input [TT_ENTRIES-1:0] tt_hold_release_vec;

  // per entry: the line check, its lowest-index blocker and whether that one is released now
  output [TT_ENTRIES-1:0] tt_blocked;
  output [TT_ENTRIES*TT_IDX_W-1:0] tt_blocker_all;
  output [TT_ENTRIES-1:0] tt_blocker_release;

  // per entry: an entry that holds a way of the same set is released now
  output [TT_ENTRIES-1:0] tt_set_release;

  wire [PAIRS-1:0] tt_pair_q;
  wire [PAIRS-1:0] tt_set_pair_q;
  wire [TT_ENTRIES*TT_ENTRIES-1:0] tt_same;
  wire [TT_ENTRIES*TT_ENTRIES-1:0] tt_same_set;
  wire [TT_ENTRIES-1:0] tt_match_new;
  wire [TT_ENTRIES-1:0] tt_match_set_new;

  reg [TT_ENTRIES-1:0] tt_block_row;
  reg [TT_ENTRIES-1:0] tt_first;
  reg [TT_ENTRIES-1:0] tt_blocked_r;
  reg [TT_ENTRIES*TT_IDX_W-1:0] tt_blocker_r;
  reg [TT_ENTRIES-1:0] tt_blocker_release_r;
  reg [TT_ENTRIES-1:0] tt_set_release_r;
  reg [TT_IDX_W-1:0] tt_index;
  integer row;
  integer col;

  // the allocated line against every stored one
  genvar entry;
  generate
    for (entry = 0; entry < TT_ENTRIES; entry = entry + 1) begin : g_match
      assign tt_match_new[entry] = tt_alloc_addr == tt_addr_all[entry*ADDR_W+:ADDR_W];
      assign tt_match_set_new[entry] = tt_alloc_addr[SET_W-1:0] == tt_addr_all[entry*ADDR_W+:SET_W];
    end
  endgenerate

  // Same-line flags are written when either entry of a pair is allocated, so the line check
  // reads flops instead of comparing addresses behind the candidate mux.
  genvar pair_row;
  genvar pair_col;
  generate
    for (pair_row = 0; pair_row < TT_ENTRIES; pair_row = pair_row + 1) begin : g_row
      for (pair_col = 0; pair_col < TT_ENTRIES; pair_col = pair_col + 1) begin : g_col
        if (pair_row < pair_col) begin : g_pair
          localparam PAIR = ((pair_row * (2 * TT_ENTRIES - pair_row - 1)) >> 1) +
              pair_col - pair_row - 1;
          reg tt_same_q;
          reg tt_same_set_q;

          always @(posedge clk or negedge rst_n) begin
            if (!rst_n) begin
              tt_same_q <= 1'b0;
              tt_same_set_q <= 1'b0;
            end else if (tt_alloc_vec[pair_row]) begin
              tt_same_q <= tt_match_new[pair_col];
              tt_same_set_q <= tt_match_set_new[pair_col];
            end else if (tt_alloc_vec[pair_col]) begin
              tt_same_q <= tt_match_new[pair_row];
              tt_same_set_q <= tt_match_set_new[pair_row];
            end
          end

          assign tt_pair_q[PAIR] = tt_same_q;
          assign tt_set_pair_q[PAIR] = tt_same_set_q;
          assign tt_same[pair_row*TT_ENTRIES+pair_col] = tt_same_q;
          assign tt_same_set[pair_row*TT_ENTRIES+pair_col] = tt_same_set_q;
        end else if (pair_row > pair_col) begin : g_mirror
          localparam MIRROR = ((pair_col * (2 * TT_ENTRIES - pair_col - 1)) >> 1) +
              pair_row - pair_col - 1;
          assign tt_same[pair_row*TT_ENTRIES+pair_col] = tt_pair_q[MIRROR];
          assign tt_same_set[pair_row*TT_ENTRIES+pair_col] = tt_set_pair_q[MIRROR];
        end else begin : g_self
          assign tt_same[pair_row*TT_ENTRIES+pair_col] = 1'b0;
          assign tt_same_set[pair_row*TT_ENTRIES+pair_col] = 1'b0;
        end
      end
    end
  endgenerate

  // blockers: an active entry on the line of any age, or an older waiting one
  always @(*) begin
    for (row = 0; row < TT_ENTRIES; row = row + 1) begin
      for (col = 0; col < TT_ENTRIES; col = col + 1) begin
        tt_block_row[col] = tt_same[row*TT_ENTRIES+col] &
            (tt_active_vec[col] | (tt_waiting_vec[col] & tt_older[col*TT_ENTRIES+row]));
      end
      tt_first = tt_block_row & (~tt_block_row + {{(TT_ENTRIES - 1) {1'b0}}, 1'b1});
      tt_index = {TT_IDX_W{1'b0}};
      for (col = 0; col < TT_ENTRIES; col = col + 1) begin
        tt_index = tt_index | ({TT_IDX_W{tt_first[col]}} & col[TT_IDX_W-1:0]);
      end
      tt_blocked_r[row] = |tt_block_row;
      tt_blocker_r[row*TT_IDX_W+:TT_IDX_W] = tt_index;
      tt_blocker_release_r[row] = |(tt_first & tt_release_vec);
      tt_set_release_r[row] = |(tt_same_set[row*TT_ENTRIES+:TT_ENTRIES] & tt_hold_release_vec);
    end
  end

  assign tt_blocked = tt_blocked_r;
  assign tt_blocker_all = tt_blocker_r;
  assign tt_blocker_release = tt_blocker_release_r;
  assign tt_set_release = tt_set_release_r;

endmodule
