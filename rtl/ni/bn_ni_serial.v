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

  // a nonempty mask to split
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
  reg [INFO_W-1:0] ni_info_q;

  // log-depth prefix OR, so the pick stays off a 64-gate chain
  reg [MASK_W-1:0] ni_prefix;
  integer s;
  always @* begin
    ni_prefix = ni_left_q;
    for (s = 1; s < MASK_W; s = s * 2) ni_prefix = ni_prefix | (ni_prefix << s);
  end

  wire [MASK_W-1:0] ni_low = ni_left_q & ~(ni_prefix << 1);
  wire [MASK_W-1:0] ni_rest = ni_left_q & ~ni_low;

  reg [NODE_W-1:0] ni_contact;
  integer n;
  always @* begin
    ni_contact = {NODE_W{1'b0}};
    for (n = 0; n < MASK_W; n = n + 1) begin
      if (ni_low[n]) ni_contact = ni_contact | n[NODE_W-1:0];
    end
  end

  assign ni_out_valid = |ni_left_q;
  assign ni_out_mask = ni_low;
  assign ni_out_contact = ni_contact;
  assign ni_out_info = ni_info_q;
  assign ni_load_ready = ~ni_out_valid | (ni_out_take & ~|ni_rest);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ni_left_q <= {MASK_W{1'b0}};
    end else if (ni_load && ni_load_ready) begin
      ni_left_q <= ni_load_mask;
    end else if (ni_out_take) begin
      ni_left_q <= ni_rest;
    end
  end

  always @(posedge clk) begin
    if (ni_load && ni_load_ready) ni_info_q <= ni_load_info;
  end

endmodule
