module bn_home_sf (
    clk,
    dr_sf_en,
    dr_sf_we,
    dr_sf_addr,
    dr_sf_wdata,
    sf_rdata
);

  parameter SETS = 256;
  parameter WAYS = 8;

  `include "bn_home_defs.vh"

  localparam SET_W = $clog2(SETS);

  input clk;
  input dr_sf_en;
  input [WAYS-1:0] dr_sf_we;
  input [SET_W-1:0] dr_sf_addr;
  input [DIR_RAM_W-1:0] dr_sf_wdata;
  output [WAYS*DIR_RAM_W-1:0] sf_rdata;

  genvar way;

  // one array per way
  generate
    for (way = 0; way < WAYS; way = way + 1) begin : g_way
      bn_ram_1p #(
          .DEPTH(SETS),
          .WIDTH(DIR_RAM_W)
      ) u_ram (
          .clk      (clk),
          .ram_en   (dr_sf_en),
          .ram_we   (dr_sf_we[way]),
          .ram_addr (dr_sf_addr),
          .ram_wdata(dr_sf_wdata),
          .ram_rdata(sf_rdata[way*DIR_RAM_W+:DIR_RAM_W])
      );
    end
  endgenerate

endmodule
