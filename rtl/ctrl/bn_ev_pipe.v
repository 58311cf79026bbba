module bn_ev_pipe (
    clk,
    rst_n,
    ev_in,
    ev_out
);

  parameter WIDTH = 1;
  parameter STAGES = 1;

  input clk;
  input rst_n;
  input [WIDTH-1:0] ev_in;
  output [WIDTH-1:0] ev_out;

  reg [WIDTH-1:0] ev_stage_q[0:STAGES-1];

  integer stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (stage = 0; stage < STAGES; stage = stage + 1) begin
        ev_stage_q[stage] <= {WIDTH{1'b0}};
      end
    end else begin
      ev_stage_q[0] <= ev_in;
      for (stage = 1; stage < STAGES; stage = stage + 1) begin
        ev_stage_q[stage] <= ev_stage_q[stage-1];
      end
    end
  end

  assign ev_out = ev_stage_q[STAGES-1];

endmodule
