module bn_ni_serial (
    clk,
    rst_n,
    ni_load,
    ni_load_ready,
    ni_load_mask,
    ni_load_info,
    ni_out_valid,
    ni_out_take,
    ni_out_mask,
    ni_out_contact,
    ni_out_info
);

  parameter INFO_W = 1;

  `include "bn_defs.vh"

  input clk;
  input rst_n;

  // a mask to split; one without a destination is taken and leaves nothing
  input ni_load;
  output ni_load_ready;
  input [MASK_W-1:0] ni_load_mask;
  input [INFO_W-1:0] ni_load_info;

  // one destination at a time, lowest ID first
  output ni_out_valid;
  input ni_out_take;
  output [MASK_W-1:0] ni_out_mask;
  output [NODE_W-1:0] ni_out_contact;
  output [INFO_W-1:0] ni_out_info;

  reg [MASK_W-1:0] ni_left_q;
  reg ni_valid_q;
  reg ni_last_q;
  reg [INFO_W-1:0] ni_info_q;

  // log-depth prefix ORs, so the pick stays off a 64-gate chain
  reg [MASK_W-1:0] ni_left_prefix;
  reg [MASK_W-1:0] ni_load_prefix;
  reg [MASK_W-1:0] ni_rest_prefix;
  integer s;
  integer t;

  always @* begin
    ni_left_prefix = ni_left_q;
    for (s = 1; s < MASK_W; s = s * 2) ni_left_prefix = ni_left_prefix | (ni_left_prefix << s);
  end

  wire [MASK_W-1:0] ni_low = ni_left_q & ~(ni_left_prefix << 1);
  wire [MASK_W-1:0] ni_rest = ni_left_q & ~ni_low;

  always @* begin
    ni_load_prefix = ni_load_mask;
    ni_rest_prefix = ni_rest;
    for (t = 1; t < MASK_W; t = t * 2) begin
      ni_load_prefix = ni_load_prefix | (ni_load_prefix << t);
      ni_rest_prefix = ni_rest_prefix | (ni_rest_prefix << t);
    end
  end

  // at most one bit set
  wire ni_load_single = ~|(ni_load_mask & (ni_load_prefix << 1));
  wire ni_rest_single = ~|(ni_rest & (ni_rest_prefix << 1));

  reg [NODE_W-1:0] ni_contact;
  integer n;
  always @* begin
    ni_contact = {NODE_W{1'b0}};
    for (n = 0; n < MASK_W; n = n + 1) begin
      if (ni_low[n]) ni_contact = ni_contact | n[NODE_W-1:0];
    end
  end

  // Whether a mask is left and whether it is the last copy are kept in flops beside the mask, so
  // that the ready sees neither a reduction of the mask nor the pick.
  wire ni_load_take = ni_load & ni_load_ready;

  assign ni_out_valid = ni_valid_q;
  assign ni_out_mask = ni_low;
  assign ni_out_contact = ni_contact;
  assign ni_out_info = ni_info_q;
  assign ni_load_ready = ~ni_valid_q | (ni_out_take & ni_last_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ni_left_q  <= {MASK_W{1'b0}};
      ni_valid_q <= 1'b0;
      ni_last_q  <= 1'b0;
    end else if (ni_load_take) begin
      ni_left_q  <= ni_load_mask;
      ni_valid_q <= |ni_load_mask;
      ni_last_q  <= ni_load_single;
    end else if (ni_out_take) begin
      ni_left_q  <= ni_rest;
      ni_valid_q <= ~ni_last_q;
      ni_last_q  <= ni_rest_single;
    end
  end

  always @(posedge clk) begin
    if (ni_load_take) ni_info_q <= ni_load_info;
  end

endmodule
