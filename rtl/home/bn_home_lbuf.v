module bn_home_lbuf (
    clk,
    rst_n,
    ri_lb_claim,
    ri_lb_we,
    ri_lb_idx,
    ri_lb_data,
    mi_lb_we,
    mi_lb_widx,
    mi_lb_wdata,
    lb_mi_wready,
    ro_lb_re,
    ro_lb_idx,
    lb_ro_gnt,
    mi_lb_re,
    mi_lb_ridx,
    lb_mi_rgnt,
    lb_rdata
);

  parameter TT_ENTRIES = 32;

  `include "bn_defs.vh"
  `include "bn_home_defs.vh"

  // Sixteen lines are too many for flops and no register file is 16 words deep, so they take the
  // 32-line one.
  localparam LB_DEPTH = (TT_ENTRIES == 16) ? 32 : TT_ENTRIES;
  localparam LB_ADDR_W = $clog2(LB_DEPTH);

  input clk;
  /* verilator lint_off UNUSEDSIGNAL */
  // the buffer holds no control state, and only its checker reads the reset
  input rst_n;
  /* verilator lint_on UNUSEDSIGNAL */

  // write port, response intake first
  input ri_lb_claim;
  input ri_lb_we;
  input [TT_IDX_W-1:0] ri_lb_idx;
  input [LINE_W-1:0] ri_lb_data;
  input mi_lb_we;
  input [TT_IDX_W-1:0] mi_lb_widx;
  input [LINE_W-1:0] mi_lb_wdata;
  output lb_mi_wready;

  // read port, response sender first
  input ro_lb_re;
  input [TT_IDX_W-1:0] ro_lb_idx;
  output lb_ro_gnt;
  input mi_lb_re;
  input [TT_IDX_W-1:0] mi_lb_ridx;
  output lb_mi_rgnt;
  output [LINE_W-1:0] lb_rdata;

  wire lb_we;
  wire [LINE_W-1:0] lb_wdata;
  wire lb_re;
  /* verilator lint_off UNUSEDSIGNAL */
  // a smaller table never names a line above its last entry, so the upper index bits go unread
  wire [TT_IDX_W-1:0] lb_widx;
  wire [TT_IDX_W-1:0] lb_ridx;
  /* verilator lint_on UNUSEDSIGNAL */

  // The write select is the claim flop rather than the intake's late write enable, which
  // depends on its checks. The memory interface does not write while the claim is up.
  assign lb_mi_wready = ~ri_lb_claim;
  assign lb_we = ri_lb_we | mi_lb_we;
  assign lb_widx = ri_lb_claim ? ri_lb_idx : mi_lb_widx;
  assign lb_wdata = ri_lb_claim ? ri_lb_data : mi_lb_wdata;

  // read arbitration
  assign lb_ro_gnt = ro_lb_re;
  assign lb_mi_rgnt = mi_lb_re & ~ro_lb_re;
  assign lb_re = ro_lb_re | mi_lb_re;
  assign lb_ridx = ro_lb_re ? ro_lb_idx : mi_lb_ridx;

  bn_ram_1r1w #(
      .DEPTH(LB_DEPTH),
      .WIDTH(LINE_W)
  ) u_ram (
      .clk      (clk),
      .ram_we   (lb_we),
      .ram_waddr(lb_widx[LB_ADDR_W-1:0]),
      .ram_wdata(lb_wdata),
      .ram_re   (lb_re),
      .ram_raddr(lb_ridx[LB_ADDR_W-1:0]),
      .ram_rdata(lb_rdata)
  );

endmodule
