module bn_ram_1p (
    clk,
    ram_en,
    ram_we,
    ram_addr,
    ram_wdata,
    ram_rdata
);

  parameter DEPTH = 256;
  parameter WIDTH = 128;

  localparam ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam FLOP_BITS = 4096;
  localparam MACRO_DEPTH = 256;
  localparam MACRO_W = 128;

  input clk;
  input ram_en;
  input ram_we;
  input [ADDR_W-1:0] ram_addr;
  input [WIDTH-1:0] ram_wdata;
  output [WIDTH-1:0] ram_rdata;

  generate
    if (DEPTH * WIDTH <= FLOP_BITS) begin : g_flops
      reg [WIDTH-1:0] ram_mem_q[0:DEPTH-1];
      reg [WIDTH-1:0] ram_rdata_q;

      always @(posedge clk) begin
        if (ram_en) begin
          if (ram_we) begin
            ram_mem_q[ram_addr] <= ram_wdata;
          end else begin
            ram_rdata_q <= ram_mem_q[ram_addr];
          end
        end
      end

      assign ram_rdata = ram_rdata_q;
    end else if (DEPTH == MACRO_DEPTH && WIDTH <= MACRO_W) begin : g_fakeram_256x128
      wire [MACRO_W-1:0] ram_wdata_pad;
      /* verilator lint_off UNUSEDSIGNAL */
      // the padding bits above WIDTH come back unread
      wire [MACRO_W-1:0] ram_rdata_pad;
      /* verilator lint_on UNUSEDSIGNAL */

      assign ram_wdata_pad[WIDTH-1:0] = ram_wdata;
      if (WIDTH < MACRO_W) begin : g_pad
        assign ram_wdata_pad[MACRO_W-1:WIDTH] = {(MACRO_W - WIDTH) {1'b0}};
      end

      fakeram_256x128 u_macro (
          .clk    (clk),
          .ce_in  (ram_en),
          .we_in  (ram_we),
          .addr_in(ram_addr),
          .wd_in  (ram_wdata_pad),
          .rd_out (ram_rdata_pad)
      );

      assign ram_rdata = ram_rdata_pad[WIDTH-1:0];
    end else begin : g_no_macro
      // stops elaboration: an array of this shape is too large for flops and has no macro
      bn_ram_1p_shape_too_large_for_flops_and_not_256_deep_by_128_wide u_no_macro ();
    end
  endgenerate

endmodule
