module tb_reconf_small;

  tb_reconf #(
      .MESH_X(2),
      .MESH_Y(2),
      .MESH_Z(2)
  ) u_bench ();

endmodule
