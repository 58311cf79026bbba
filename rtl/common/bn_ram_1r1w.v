module bn_ram_1r1w (
    clk,
    ram_we,
    ram_waddr,
    ram_wdata,
    ram_re,
    ram_raddr,
    ram_rdata
);

  parameter DEPTH = 32;
  parameter WIDTH = 64;

  localparam ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam FLOP_BITS = 4096;

  // register file macros: 32 x 46, 64 x 64 and 128 x 64
  localparam BANK_W = (DEPTH == 32) ? 46 : 64;
  localparam BANKS = (WIDTH + BANK_W - 1) / BANK_W;
  localparam PAD_W = BANKS * BANK_W;

  input clk;
  input ram_we;
  input [ADDR_W-1:0] ram_waddr;
  input [WIDTH-1:0] ram_wdata;
  input ram_re;
  input [ADDR_W-1:0] ram_raddr;
  output [WIDTH-1:0] ram_rdata;

  generate
    if (DEPTH * WIDTH <= FLOP_BITS) begin : g_flops
      reg [WIDTH-1:0] ram_mem_q[0:DEPTH-1];
      reg [WIDTH-1:0] ram_rdata_q;

      always @(posedge clk) begin
        if (ram_we) begin
          ram_mem_q[ram_waddr] <= ram_wdata;
        end
        if (ram_re) begin
          ram_rdata_q <= ram_mem_q[ram_raddr];
        end
      end

      assign ram_rdata = ram_rdata_q;
    end else if (DEPTH == 32 || DEPTH == 64 || DEPTH == 128) begin : g_regfile
      genvar bank;
      wire [PAD_W-1:0] ram_wdata_pad;
      /* verilator lint_off UNUSEDSIGNAL */
      // the padding bits of the last bank come back unread
      wire [PAD_W-1:0] ram_rdata_pad;
      /* verilator lint_on UNUSEDSIGNAL */

      assign ram_wdata_pad[WIDTH-1:0] = ram_wdata;
      if (WIDTH < PAD_W) begin : g_pad
        assign ram_wdata_pad[PAD_W-1:WIDTH] = {(PAD_W - WIDTH) {1'b0}};
      end

      for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
        if (DEPTH == 32) begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (ram_re),
              .wen_in   (ram_we),
              .raddr_in (ram_raddr),
              .waddr_in (ram_waddr),
              .wdata_in (ram_wdata_pad[bank*BANK_W+:BANK_W]),
              .wmask_in ({BANK_W{1'b1}}),
              .rdata_out(ram_rdata_pad[bank*BANK_W+:BANK_W])
          );
        end else if (DEPTH == 64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (ram_re),
              .wen_in   (ram_we),
              .raddr_in (ram_raddr),
              .waddr_in (ram_waddr),
              .wdata_in (ram_wdata_pad[bank*BANK_W+:BANK_W]),
              .wmask_in ({BANK_W{1'b1}}),
              .rdata_out(ram_rdata_pad[bank*BANK_W+:BANK_W])
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (ram_re),
              .wen_in   (ram_we),
              .raddr_in (ram_raddr),
              .waddr_in (ram_waddr),
              .wdata_in (ram_wdata_pad[bank*BANK_W+:BANK_W]),
              .wmask_in ({BANK_W{1'b1}}),
              .rdata_out(ram_rdata_pad[bank*BANK_W+:BANK_W])
          );
        end
      end

      assign ram_rdata = ram_rdata_pad[WIDTH-1:0];
    end else begin : g_no_macro
      // stops elaboration: an array of this shape is too large for flops and has no macro
      bn_ram_1r1w_shape_too_large_for_flops_and_not_32_64_or_128_deep u_no_macro ();
    end
  endgenerate

endmodule
