module bn_rr_arb (
    clk,
    rst_n,
    arb_req,
    arb_adv,
    arb_gnt
);

  parameter N = 4;

  localparam [N-1:0] ARB_ONE = 1;
  localparam [N-1:0] ARB_ALL = {N{1'b1}};

  input clk;
  input rst_n;
  input [N-1:0] arb_req;
  input arb_adv;
  output [N-1:0] arb_gnt;

  // priority mask, ones from the pointer upward
  reg  [N-1:0] arb_mask_q;

  wire [N-1:0] arb_req_high;
  wire [N-1:0] arb_pick_high;
  wire [N-1:0] arb_pick_any;
  wire [N-1:0] arb_mask_next;

  // lowest request at or after the pointer, else the lowest request
  assign arb_req_high = arb_req & arb_mask_q;
  assign arb_pick_high = arb_req_high & (~arb_req_high + ARB_ONE);
  assign arb_pick_any = arb_req & (~arb_req + ARB_ONE);
  assign arb_gnt = (|arb_req_high) ? arb_pick_high : arb_pick_any;

  // a grant of the top index leaves an empty mask, which ranks like pointer 0
  assign arb_mask_next = ~((arb_gnt << 1) - ARB_ONE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_mask_q <= ARB_ALL;
    end else if (arb_adv & (|arb_req)) begin
      arb_mask_q <= arb_mask_next;
    end
  end

endmodule
