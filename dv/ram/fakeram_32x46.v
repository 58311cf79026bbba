module fakeram_32x46 (
    clk,
    ce_in,
    we_in,
    addr_in,
    wd_in,
    rd_out
);

  localparam DEPTH = 32;
  localparam WIDTH = 46;
  localparam ADDR_W = 5;

  input clk;
  input ce_in;
  input we_in;
  input [ADDR_W-1:0] addr_in;
  input [WIDTH-1:0] wd_in;
  output [WIDTH-1:0] rd_out;

  reg [WIDTH-1:0] mem_q[0:DEPTH-1];
  reg [WIDTH-1:0] rd_out_q;

  assign rd_out = rd_out_q;

  // the read port of a one-port macro is undefined in a write cycle
  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem_q[addr_in] <= wd_in;
        rd_out_q <= {WIDTH{1'bx}};
      end else begin
        rd_out_q <= mem_q[addr_in];
      end
    end
  end

endmodule
