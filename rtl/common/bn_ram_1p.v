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

  // one-port macro of 32 x 46, in banks side by side
  localparam BANK_DEPTH = 32;
  localparam BANK_W = 46;
  localparam BANKS = (WIDTH + BANK_W - 1) / BANK_W;
  localparam PAD_W = BANKS * BANK_W;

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
    end else if (DEPTH == BANK_DEPTH) begin : g_fakeram_32x46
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
        fakeram_32x46 u_macro (
            .clk    (clk),
            .ce_in  (ram_en),
            .we_in  (ram_we),
            .addr_in(ram_addr),
            .wd_in  (ram_wdata_pad[bank*BANK_W+:BANK_W]),
            .rd_out (ram_rdata_pad[bank*BANK_W+:BANK_W])
        );
      end

      assign ram_rdata = ram_rdata_pad[WIDTH-1:0];
    end else begin : g_no_macro
      // stops elaboration: an array of this shape is too large for flops and has no macro
      bn_ram_1p_shape_too_large_for_flops_and_not_32_deep_or_256_by_128 u_no_macro ();
    end
  endgenerate

endmodule
