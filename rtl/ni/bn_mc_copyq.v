module bn_mc_copyq (
    clk,
    rst_n,
    mc_in_valid,
    mc_in_ready,
    mc_in_copy,
    mc_in_contact,
    mc_in_share,
    mc_in_info,
    mc_out_valid,
    mc_out_take,
    mc_out_contact,
    mc_out_share,
    mc_out_info,
    mc_busy
);

  parameter INFO_W = 1;
  parameter DEPTH = 2;
  parameter CNT_W = 2;

  `include "bn_defs.vh"

  input clk;
  input rst_n;

  // one planned multicast, up to one copy per partition
  input mc_in_valid;
  output mc_in_ready;
  input [MAX_PARTS-1:0] mc_in_copy;
  input [MAX_PARTS*NODE_W-1:0] mc_in_contact;
  input [MAX_PARTS*MASK_W-1:0] mc_in_share;
  input [INFO_W-1:0] mc_in_info;

  // copies one at a time, ascending partition
  output mc_out_valid;
  input mc_out_take;
  output [NODE_W-1:0] mc_out_contact;
  output [MASK_W-1:0] mc_out_share;
  output [INFO_W-1:0] mc_out_info;

  output mc_busy;

  localparam ENTRY_W = MAX_PARTS + MAX_PARTS * NODE_W + MAX_PARTS * MASK_W + INFO_W;

  wire mc_front_valid;
  wire mc_full;
  wire [ENTRY_W-1:0] mc_front;
  wire [CNT_W-1:0] mc_count;
  reg [MAX_PARTS-1:0] mc_sent_q;

  wire [MAX_PARTS-1:0] mc_front_copy = mc_front[ENTRY_W-1-:MAX_PARTS];
  wire [MAX_PARTS*NODE_W-1:0] mc_front_contact =
      mc_front[MAX_PARTS*MASK_W+INFO_W+:MAX_PARTS*NODE_W];
  wire [MAX_PARTS*MASK_W-1:0] mc_front_share = mc_front[INFO_W+:MAX_PARTS*MASK_W];

  // lowest copy not yet sent
  wire [MAX_PARTS-1:0] mc_left = mc_front_copy & ~mc_sent_q;
  wire [MAX_PARTS-1:0] mc_below;
  wire [MAX_PARTS-1:0] mc_pick = mc_left & ~mc_below;
  wire mc_last = ~|(mc_left & ~mc_pick);
  wire mc_pop = mc_front_valid & mc_out_take & mc_last;
  wire mc_push = mc_in_valid & mc_in_ready & |mc_in_copy;

  genvar p;
  generate
    for (p = 0; p < MAX_PARTS; p = p + 1) begin : g_below
      if (p == 0) begin : g_first
        assign mc_below[p] = 1'b0;
      end else begin : g_rest
        assign mc_below[p] = mc_below[p-1] | mc_left[p-1];
      end
    end
  endgenerate

  assign mc_in_ready = ~mc_full | mc_pop;
  assign mc_out_valid = mc_front_valid;
  assign mc_out_info = mc_front[INFO_W-1:0];
  assign mc_busy = |mc_count;

  // copy select
  reg [NODE_W-1:0] mc_contact;
  reg [MASK_W-1:0] mc_share;
  integer i;
  always @* begin
    mc_contact = {NODE_W{1'b0}};
    mc_share   = {MASK_W{1'b0}};
    for (i = 0; i < MAX_PARTS; i = i + 1) begin
      if (mc_pick[i]) begin
        mc_contact = mc_contact | mc_front_contact[i*NODE_W+:NODE_W];
        mc_share   = mc_share | mc_front_share[i*MASK_W+:MASK_W];
      end
    end
  end

  assign mc_out_contact = mc_contact;
  assign mc_out_share   = mc_share;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mc_sent_q <= {MAX_PARTS{1'b0}};
    end else if (mc_front_valid && mc_out_take) begin
      mc_sent_q <= mc_last ? {MAX_PARTS{1'b0}} : (mc_sent_q | mc_pick);
    end
  end

  bn_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(DEPTH),
      .CNT_W(CNT_W)
  ) u_queue (
      .clk     (clk),
      .rst_n   (rst_n),
      .ff_push (mc_push),
      .ff_din  ({mc_in_copy, mc_in_contact, mc_in_share, mc_in_info}),
      .ff_pop  (mc_pop),
      .ff_dout (mc_front),
      .ff_valid(mc_front_valid),
      .ff_full (mc_full),
      .ff_count(mc_count)
  );

endmodule
