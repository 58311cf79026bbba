module bn_ni_ej_lane (
    clk,
    rst_n,
    ni_arrive,
    ni_arrive_data,
    ni_front_valid,
    ni_front_data,
    ni_take,
    ni_count,
    ni_credit
);

  parameter WIDTH = 1;
  parameter DEPTH = 4;
  parameter CNT_W = 3;

  input clk;
  input rst_n;

  // flit of this class in the router's Local output register
  input ni_arrive;
  input [WIDTH-1:0] ni_arrive_data;

  // buffer front, or the arriving flit while the buffer is empty
  output ni_front_valid;
  output [WIDTH-1:0] ni_front_data;
  input ni_take;

  output [CNT_W-1:0] ni_count;
  output reg ni_credit;

  wire ni_held;
  wire [WIDTH-1:0] ni_held_data;

  wire ni_push = ni_arrive & (ni_held | ~ni_take);
  wire ni_pop = ni_held & ni_take;

  assign ni_front_valid = ni_held | ni_arrive;
  assign ni_front_data  = ni_held ? ni_held_data : ni_arrive_data;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ni_credit <= 1'b0;
    else ni_credit <= ni_front_valid & ni_take;
  end

  bn_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH),
      .CNT_W(CNT_W)
  ) u_buffer (
      .clk     (clk),
      .rst_n   (rst_n),
      .ff_push (ni_push),
      .ff_din  (ni_arrive_data),
      .ff_pop  (ni_pop),
      .ff_dout (ni_held_data),
      .ff_valid(ni_held),
      // the router's credit counter keeps the buffer from filling past DEPTH
      /* verilator lint_off PINCONNECTEMPTY */
      .ff_full (),
      /* verilator lint_on PINCONNECTEMPTY */
      .ff_count(ni_count)
  );

endmodule
