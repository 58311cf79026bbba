module bn_link_chk (
    clk,
    rst_n,
    cr_count,
    cr_gnt_valid,
    cr_gnt_vc,
    cr_link_valid,
    cr_link_vc,
    cr_in_valid,
    cr_in_vc,
    cr_stored,
    cr_returning
);

  // NODE_ID and PORT_ID name the sender's output. With INJECT set, PORT_L names the injection
  // from the network interface into the Local input instead.
  parameter int NODE_ID = 0;
  parameter int PORT_ID = 1;
  parameter bit INJECT = 1'b0;
  parameter logic [7:0] VC_SET = 8'hff;

  /* verilator lint_off UNUSEDPARAM */
  `include "bn_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int CNT_W = VC_CNT_W;

  input logic clk;
  input logic rst_n;
  input logic [NUM_VC*CNT_W-1:0] cr_count;
  input logic cr_gnt_valid;
  input logic [VC_W-1:0] cr_gnt_vc;
  input logic cr_link_valid;
  input logic [VC_W-1:0] cr_link_vc;
  input logic cr_in_valid;
  input logic [VC_W-1:0] cr_in_vc;
  input logic [NUM_VC*CNT_W-1:0] cr_stored;
  input logic [NUM_VC*CNT_W-1:0] cr_returning;

  function automatic int vc_depth(input int vc);
    return (vc % NUM_VCC == int'(VCC_RSP)) ? VC_DEPTH_RSP : VC_DEPTH;
  endfunction

  // credits at the sender plus flits and credits on their way equal the buffer depth
  logic [NUM_VC-1:0] unbalanced;
  int first_vc;
  int first_sum;

  always_comb begin
    unbalanced = '0;
    first_vc   = 0;
    first_sum  = 0;
    for (int vc = NUM_VC - 1; vc >= 0; vc--) begin
      int sum;
      sum = int'(cr_count[vc*CNT_W+:CNT_W]) + int'(cr_stored[vc*CNT_W+:CNT_W]) +
          int'(cr_returning[vc*CNT_W+:CNT_W]) + int'(cr_gnt_valid && int'(cr_gnt_vc) == vc) +
          int'(cr_link_valid && int'(cr_link_vc) == vc) + int'(cr_in_valid && int'(cr_in_vc) == vc);
      if (VC_SET[vc] && sum != vc_depth(vc)) begin
        unbalanced[vc] = 1'b1;
        first_vc = vc;
        first_sum = sum;
      end
    end
  end

  a_credit_balance :
  assert property (@(posedge clk) disable iff (!rst_n) unbalanced == '0)
  else
    $error(
        "bn_link_chk: node %0d %s %0d VC %0d holds %0d credits and flits, depth %0d",
        NODE_ID,
        INJECT ? "injection into port" : "output port",
        PORT_ID,
        $sampled(
            first_vc
        ),
        $sampled(
            first_sum
        ),
        vc_depth(
            $sampled(first_vc)
        )
    );

endmodule
