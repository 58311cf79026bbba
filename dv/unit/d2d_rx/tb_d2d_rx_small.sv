module tb_d2d_rx_small;

  tb_d2d_rx #(
      .FLIT_W      (8),
      .SEQ_W       (3),
      .LANES       (56),
      .LANE_GROUPS (2),
      .GROUP_SPARES(2)
  ) u_bench ();

endmodule
