module bn_reset_sync_clk (
    clk,
    rst_n,
    rs_rst_n,
    rs_run
);

  input clk;
  input rst_n;
  output rs_rst_n;
  output rs_run;

  reg rs_meta_q;
  reg rs_sync_q;
  reg rs_run_q;

  assign rs_rst_n = rs_sync_q;
  assign rs_run   = rs_run_q;

  // rst_n is taken as data for both of its edges, so that the reset net, and every register that
  // it clears, changes only after a rising edge of clk. rst_n must be low for three edges.
  // rs_run_q is a twin of rs_sync_q so that logic never reads the reset net.
  always @(posedge clk) begin
    rs_meta_q <= rst_n;
    rs_sync_q <= rs_meta_q;
    rs_run_q  <= rs_meta_q;
  end

endmodule
