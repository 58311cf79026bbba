module bn_input_unit_cov (
    input logic clk,
    input logic rst_n,

    input logic [7:0] vc_built,
    input logic iu_in_valid_s1,
    input logic [2:0] iu_in_vc_s1,
    input logic [7:0] iu_pop_s2,
    input logic al_in_gnt_s2,
    input logic [2:0] al_in_vc_s2
);

  localparam int DEPTH = 4;
  localparam int DEPTH_RSP = 6;

  // occupancy per VC, counted from pushes and pops
  logic [2:0] fill_q[8];
  logic vc_full;
  logic rsp_vc_full;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int vc = 0; vc < 8; vc++) fill_q[vc] <= '0;
    end else begin
      for (int vc = 0; vc < 8; vc++) begin
        fill_q[vc] <= fill_q[vc] + 3'(iu_in_valid_s1 && iu_in_vc_s1 == vc && vc_built[vc]) -
            3'(iu_pop_s2[vc]);
      end
    end
  end

  always_comb begin
    vc_full = 1'b0;
    rsp_vc_full = 1'b0;
    for (int vc = 0; vc < 8; vc++) begin
      if (vc % 4 == 3) begin
        if (fill_q[vc] == DEPTH_RSP) rsp_vc_full = 1'b1;
      end else if (fill_q[vc] == DEPTH) begin
        vc_full = 1'b1;
      end
    end
  end

  c_vc_buffer_full :
  cover property (@(posedge clk) disable iff (!rst_n) vc_full);
  c_rsp_vc_buffer_full :
  cover property (@(posedge clk) disable iff (!rst_n) rsp_vc_full);

  // a grant that leaves part of the residual for a later cycle
  c_residual_over_cycles :
  cover property (@(posedge clk) disable iff (!rst_n) al_in_gnt_s2 && !iu_pop_s2[al_in_vc_s2]);

  c_reset_with_input_register :
  cover property (@(posedge clk) rst_n && iu_in_valid_s1 ##1 !rst_n);

endmodule

bind bn_input_unit bn_input_unit_cov u_bn_input_unit_cov (
    .clk           (clk),
    .rst_n         (rst_n),
    .vc_built      (VC_BUILT),
    .iu_in_valid_s1(iu_in_valid_s1),
    .iu_in_vc_s1   (iu_in_vc_s1),
    .iu_pop_s2     (iu_pop_s2),
    .al_in_gnt_s2  (al_in_gnt_s2),
    .al_in_vc_s2   (al_in_vc_s2)
);
