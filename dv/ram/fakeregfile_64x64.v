module fakeregfile_64x64 (
    rclk,
    wclk,
    ren_in,
    wen_in,
    raddr_in,
    waddr_in,
    wdata_in,
    wmask_in,
    rdata_out
);

  localparam DEPTH = 64;
  localparam WIDTH = 64;
  localparam ADDR_W = 6;

  input rclk;
  input wclk;
  input ren_in;
  input wen_in;
  input [ADDR_W-1:0] raddr_in;
  input [ADDR_W-1:0] waddr_in;
  input [WIDTH-1:0] wdata_in;
  input [WIDTH-1:0] wmask_in;
  output [WIDTH-1:0] rdata_out;

  reg [WIDTH-1:0] mem_q[0:DEPTH-1];
  reg [WIDTH-1:0] rdata_out_q;

  assign rdata_out = rdata_out_q;

  // masked write
  always @(posedge wclk) begin
    if (wen_in) begin
      mem_q[waddr_in] <= (mem_q[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // bits that are written in the read cycle come back undefined
  always @(posedge rclk) begin
    if (ren_in) begin
      if (wen_in && (waddr_in == raddr_in)) begin
        rdata_out_q <= (mem_q[raddr_in] & ~wmask_in) | ({WIDTH{1'bx}} & wmask_in);
      end else begin
        rdata_out_q <= mem_q[raddr_in];
      end
    end
  end

endmodule
