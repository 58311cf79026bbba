`timescale 1ns / 1ps

module tb_d2d_link_apb (
    input logic clk,
    input logic running,
    output logic psel,
    output logic penable,
    output logic pwrite,
    output logic [11:0] paddr,
    output logic [31:0] pwdata,
    input logic [31:0] prdata,
    input logic pready,
    input logic pslverr
);
  import tb_d2d_link_pkg::*;

  parameter string NAME = "adapter";

  // the adapter answers in its first access cycle, so a wait state is an error
  localparam int ACCESS_LIMIT = 4;

  initial begin
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
  end

  always @(posedge clk) begin
    if (running !== 1'b1 && pready === 1'b1) fail($sformatf("%s: pready high in reset", NAME));
  end

  task automatic access (input bit write, input bit [11:0] addr, input bit [31:0] wdata,
                         output bit [31:0] rdata, output bit error);  /*verilator no_inline_task*/
    int waited = 0;
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = write ? wdata : '0;
    @(negedge clk);
    penable = 1'b1;
    forever begin
      @(posedge clk);
      waited++;
      if (pready === 1'b1 || waited >= ACCESS_LIMIT) break;
    end
    rdata = prdata;
    error = pslverr;
    if (pready !== 1'b1) begin
      fail($sformatf("%s: access to 0x%03h not complete after %0d cycles", NAME, addr, waited));
    end else if (waited > 1) begin
      fail($sformatf("%s: access to 0x%03h took %0d wait states", NAME, addr, waited - 1));
    end
    if ($isunknown(pslverr) || (!write && $isunknown(prdata))) begin
      fail($sformatf("%s: access to 0x%03h returned unknown bits", NAME, addr));
    end
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
  endtask

  task automatic write(input bit [11:0] addr, input bit [31:0] data);  /*verilator no_inline_task*/
    bit [31:0] unused;
    bit error;
    access (1'b1, addr, data, unused, error);
    if (error)
      fail($sformatf("%s: write of 0x%08h to 0x%03h answered with pslverr", NAME, data, addr));
  endtask

  task automatic read(input bit [11:0] addr, output bit [31:0] data);  /*verilator no_inline_task*/
    bit error;
    access (1'b0, addr, '0, data, error);
    if (error) fail($sformatf("%s: read of 0x%03h answered with pslverr", NAME, addr));
  endtask

  task automatic expect_read(input bit [11:0] addr, input bit [31:0] expected,
                             input bit [31:0] mask,
                             input string what);  /*verilator no_inline_task*/
    bit [31:0] data;
    read(addr, data);
    if ((data & mask) == (expected & mask)) begin
      pass();
    end else begin
      fail(
          $sformatf(
          "%s: %s reads 0x%08h, expected 0x%08h under mask 0x%08h", NAME, what, data, expected, mask
          ));
    end
  endtask

endmodule
