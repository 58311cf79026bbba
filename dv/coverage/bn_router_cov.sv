module bn_router_cov (
    input logic clk,
    input logic rst_n,

    input logic [ 6:0] li_valid_lk,
    input logic [55:0] iu_front_valid_s2,
    input logic [ 6:0] iu_st_valid_s3,
    input logic [ 6:0] al_in_gnt_s2,
    input logic [48:0] al_in_ports_s2,
    input logic [ 6:0] lo_valid_lk,
    input logic [ 6:0] lo_head_lk,
    input logic [ 6:0] lo_tail_lk,
    input logic [20:0] lo_vc_lk
);

  localparam logic [1:0] RSP_CLASS = 2'd3;

  logic [6:0] line_rsp_out;
  logic multi_grant;

  // a line RSP head leaves with its body behind it
  always_comb begin
    for (int port = 0; port < 7; port++) begin
      line_rsp_out[port] = lo_valid_lk[port] && lo_head_lk[port] && !lo_tail_lk[port] &&
          lo_vc_lk[3*port+:2] == RSP_CLASS;
    end
  end

  always_comb begin
    multi_grant = 1'b0;
    for (int port = 0; port < 7; port++) begin
      if (al_in_gnt_s2[port] && $countones(al_in_ports_s2[7*port+:7]) > 1) multi_grant = 1'b1;
    end
  end

  // line RSPs per output direction
  c_line_rsp_out_local :
  cover property (@(posedge clk) disable iff (!rst_n) line_rsp_out[0]);
  c_line_rsp_out_east :
  cover property (@(posedge clk) disable iff (!rst_n) line_rsp_out[1]);
  c_line_rsp_out_west :
  cover property (@(posedge clk) disable iff (!rst_n) line_rsp_out[2]);
  c_line_rsp_out_north :
  cover property (@(posedge clk) disable iff (!rst_n) line_rsp_out[3]);
  c_line_rsp_out_south :
  cover property (@(posedge clk) disable iff (!rst_n) line_rsp_out[4]);
  c_line_rsp_out_up :
  cover property (@(posedge clk) disable iff (!rst_n) line_rsp_out[5]);
  c_line_rsp_out_down :
  cover property (@(posedge clk) disable iff (!rst_n) line_rsp_out[6]);

  c_multicast_multi_grant :
  cover property (@(posedge clk) disable iff (!rst_n) multi_grant);

  // reset while a stage holds a flit; reset is asserted between edges
  c_reset_with_link_input :
  cover property (@(posedge clk) rst_n && |li_valid_lk ##1 !rst_n);
  c_reset_with_buffered_flit :
  cover property (@(posedge clk) rst_n && |iu_front_valid_s2 ##1 !rst_n);
  c_reset_with_switch_flit :
  cover property (@(posedge clk) rst_n && |iu_st_valid_s3 ##1 !rst_n);
  c_reset_with_link_output :
  cover property (@(posedge clk) rst_n && |lo_valid_lk ##1 !rst_n);

endmodule

bind bn_router bn_router_cov u_bn_router_cov (
    .clk              (clk),
    .rst_n            (rst_n),
    .li_valid_lk      (li_valid_lk),
    .iu_front_valid_s2(iu_front_valid_s2),
    .iu_st_valid_s3   (iu_st_valid_s3),
    .al_in_gnt_s2     (al_in_gnt_s2),
    .al_in_ports_s2   (al_in_ports_s2),
    .lo_valid_lk      (lo_valid_lk),
    .lo_head_lk       (lo_head_lk),
    .lo_tail_lk       (lo_tail_lk),
    .lo_vc_lk         (lo_vc_lk)
);
