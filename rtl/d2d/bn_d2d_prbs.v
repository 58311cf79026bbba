module bn_d2d_prbs (
    clk,
    rst_n,
    pg_start,
    pg_stop,
    pg_active,
    pg_last,
    pg_window,
    pc_start,
    pc_stop,
    ln_rx_raw,
    pc_last,
    pc_fail
);

  parameter FLIT_W = 128;
  parameter SEQ_W = 6;
  parameter LANES = 184;
  parameter LANE_GROUPS = 4;
  parameter GROUP_SPARES = 2;
  parameter PATTERN_CYCLES = 128;

  `include "bn_d2d_defs.vh"

  // The far TACK is seen one cycle after its last bit leaves the vote, and the checker's window
  // loads at that edge, so the first pattern cycle compared is VOTE_LAT + 1.
  localparam integer CHECK_FIRST = VOTE_LAT + 1;
  localparam LEFT_W = $clog2(PATTERN_CYCLES);
  localparam integer GEN_LAST = PATTERN_CYCLES - 1;
  localparam integer CHECK_LAST = PATTERN_CYCLES - CHECK_FIRST - 1;
  localparam [LEFT_W-1:0] LEFT_GEN = GEN_LAST[LEFT_W-1:0];
  localparam [LEFT_W-1:0] LEFT_CHECK = CHECK_LAST[LEFT_W-1:0];
  localparam [LEFT_W-1:0] LEFT_ZERO = {LEFT_W{1'b0}};

  // window of LANES sequence bits from index first, lane 0 lowest
  // no coverage: the window seeds are localparams
  /* verilator coverage_off */
  function [LANES-1:0] prbs_window;
    input integer first;
    reg [PRBS_ORDER-1:0] state;
    integer index;
    begin
      state = {PRBS_ORDER{1'b1}};
      prbs_window = {LANES{1'b0}};
      for (index = 0; index < first + LANES; index = index + 1) begin
        if (index >= first) prbs_window[index-first] = state[0];
        state = {state[0] ^ state[PRBS_ORDER-PRBS_TAP], state[PRBS_ORDER-1:1]};
      end
    end
  endfunction
  /* verilator coverage_on */

  localparam [LANES-1:0] GEN_SEED = prbs_window(0);
  localparam [LANES-1:0] CHECK_SEED = prbs_window(CHECK_FIRST);

  input clk;
  input rst_n;

  // generator: the window reaches the lanes from the cycle after pg_start
  input pg_start;
  input pg_stop;
  output pg_active;
  output pg_last;
  output [LANES-1:0] pg_window;

  // checker on the raw lanes, started by the far TACK
  input pc_start;
  input pc_stop;
  input [LANES-1:0] ln_rx_raw;
  output pc_last;
  output [LANES-1:0] pc_fail;

  reg pg_active_q;
  reg [LEFT_W-1:0] pg_left_q;
  reg [LANES-1:0] pg_window_q;
  reg pc_active_q;
  reg [LEFT_W-1:0] pc_left_q;
  reg [LANES-1:0] pc_window_q;
  reg [LANES-1:0] pc_fail_q;

  wire [LANES-1:0] pg_window_next;
  wire [LANES-1:0] pc_window_next;

  assign pg_active = pg_active_q;
  assign pg_last = pg_active_q & (pg_left_q == LEFT_ZERO);
  assign pg_window = pg_window_q;
  assign pc_last = pc_active_q & (pc_left_q == LEFT_ZERO);
  assign pc_fail = pc_fail_q;

  // p[n + LANES] = p[n + LANES - 15] ^ p[n + LANES - 14]
  assign pg_window_next = {
    pg_window_q[LANES-PRBS_ORDER] ^ pg_window_q[LANES-PRBS_TAP], pg_window_q[LANES-1:1]
  };
  assign pc_window_next = {
    pc_window_q[LANES-PRBS_ORDER] ^ pc_window_q[LANES-PRBS_TAP], pc_window_q[LANES-1:1]
  };

  // generator
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pg_active_q <= 1'b0;
      pg_left_q   <= LEFT_ZERO;
      pg_window_q <= {LANES{1'b0}};
    end else if (pg_start) begin
      pg_active_q <= 1'b1;
      pg_left_q   <= LEFT_GEN;
      pg_window_q <= GEN_SEED;
    end else if (pg_stop | pg_last) begin
      pg_active_q <= 1'b0;
    end else if (pg_active_q) begin
      pg_left_q   <= pg_left_q - 1'b1;
      pg_window_q <= pg_window_next;
    end
  end

  // checker
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pc_active_q <= 1'b0;
      pc_left_q   <= LEFT_ZERO;
      pc_window_q <= {LANES{1'b0}};
      pc_fail_q   <= {LANES{1'b0}};
    end else if (pc_start) begin
      pc_active_q <= 1'b1;
      pc_left_q   <= LEFT_CHECK;
      pc_window_q <= CHECK_SEED;
      pc_fail_q   <= {LANES{1'b0}};
    end else if (pc_stop) begin
      pc_active_q <= 1'b0;
    end else if (pc_active_q) begin
      pc_fail_q   <= pc_fail_q | (ln_rx_raw ^ pc_window_q);
      pc_window_q <= pc_window_next;
      if (pc_last) begin
        pc_active_q <= 1'b0;
      end else begin
        pc_left_q <= pc_left_q - 1'b1;
      end
    end
  end

endmodule
