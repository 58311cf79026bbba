module bn_reset_sync (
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

  // rs_run_q is a twin of rs_sync_q so that logic never reads the reset net
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rs_meta_q <= 1'b0;
      rs_sync_q <= 1'b0;
      rs_run_q  <= 1'b0;
    end else begin
      rs_meta_q <= 1'b1;
      rs_sync_q <= rs_meta_q;
      rs_run_q  <= rs_meta_q;
    end
  end

endmodule
