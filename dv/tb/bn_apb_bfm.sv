module bn_apb_bfm (
    input logic clk,
    input logic rst_n,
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
  import bn_tb_pkg::*;

  // access-phase cycles allowed before pready
  localparam int ACCESS_LIMIT = 4;

  int accesses = 0;
  int max_wait = 0;

  // one access in progress, run by the bus process below
  bit busy = 1'b0;
  bit job_write;
  bit [11:0] job_addr;
  bit [31:0] job_wdata;
  bit [31:0] job_rdata;
  bit job_error;

  function automatic string access_name();
    return $sformatf("apb %s 0x%03h", job_write ? "write" : "read", job_addr);
  endfunction

  always @(posedge clk) begin
    if (reset_checks) begin
      if ($isunknown(pready) && (psel || !running)) fail("pready unknown");
      else if (!running && pready) fail("pready high before the block runs");
    end
  end

  initial begin
    int waited;

    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;

    forever begin
      wait (busy);

      @(negedge clk);
      psel = 1'b1;
      penable = 1'b0;
      pwrite = job_write;
      paddr = job_addr;
      pwdata = job_write ? job_wdata : '0;

      @(negedge clk);
      penable = 1'b1;

      waited  = 0;
      forever begin
        @(posedge clk);
        waited++;
        if (pready === 1'b1) break;
        if (waited >= ACCESS_LIMIT) begin
          fail($sformatf("%s not complete after %0d access cycles", access_name(), waited));
          break;
        end
      end

      job_rdata = prdata;
      job_error = pslverr;
      if ($isunknown(pslverr) || (!job_write && !pslverr && $isunknown(prdata))) begin
        fail($sformatf("%s: pslverr %b prdata 0x%08h unknown", access_name(), pslverr, prdata));
      end
      accesses++;
      if (waited > max_wait) max_wait = waited;

      @(negedge clk);
      psel = 1'b0;
      penable = 1'b0;
      pwrite = 1'b0;
      busy = 1'b0;
    end
  end

  // the access starts at the next falling edge
  task automatic run(bit write, bit [11:0] addr, bit [31:0] wdata);
    wait (!busy);
    job_write = write;
    job_addr = addr;
    job_wdata = wdata;
    busy = 1'b1;
    wait (!busy);
  endtask

  task automatic apb_write(input bit [11:0] addr, input bit [31:0] data,
                           input bit expect_error = 1'b0);
    run(1'b1, addr, data);
    bn_tb::check_error(1'b1, addr, data, job_error, expect_error);
  endtask

  // a write whose response the caller judges
  task automatic apb_write_response(input bit [11:0] addr, input bit [31:0] data, output bit error);
    run(1'b1, addr, data);
    error = job_error;
  endtask

  // A write followed by a second access with no idle cycle, its setup phase in the cycle after the
  // write completes. It drives the bus itself, so no other access may be started meanwhile.
  // first_span counts the falling edges from the call to the completion of the write.
  task automatic apb_write_chained(
      input bit [11:0] addr, input bit [31:0] data, input bit next_write,
      input bit [11:0] next_addr, input bit [31:0] next_wdata, output bit error,
      output bit next_error, output bit [31:0] next_rdata, output int first_span);
    int waited;
    wait (!busy);
    first_span = 0;
    for (int phase = 0; phase < 2; phase++) begin
      job_write = phase == 0 ? 1'b1 : next_write;
      job_addr  = phase == 0 ? addr : next_addr;
      job_wdata = phase == 0 ? data : next_wdata;
      @(negedge clk);
      if (phase == 0) first_span++;
      psel = 1'b1;
      penable = 1'b0;
      pwrite = job_write;
      paddr = job_addr;
      pwdata = job_write ? job_wdata : '0;

      @(negedge clk);
      if (phase == 0) first_span++;
      penable = 1'b1;

      waited  = 0;
      forever begin
        @(posedge clk);
        waited++;
        if (pready === 1'b1) break;
        if (waited >= ACCESS_LIMIT) begin
          fail($sformatf("%s not complete after %0d access cycles", access_name(), waited));
          break;
        end
        @(negedge clk);
        if (phase == 0) first_span++;
      end
      if ($isunknown(pslverr) || (!job_write && !pslverr && $isunknown(prdata))) begin
        fail($sformatf("%s: pslverr %b prdata 0x%08h unknown", access_name(), pslverr, prdata));
      end
      accesses++;
      if (waited > max_wait) max_wait = waited;
      if (phase == 0) error = pslverr;
      next_error = pslverr;
      next_rdata = prdata;
    end
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
  endtask

  task automatic apb_read(input bit [11:0] addr, output bit [31:0] data,
                          input bit expect_error = 1'b0);
    run(1'b0, addr, '0);
    data = job_rdata;
    bn_tb::check_error(1'b0, addr, data, job_error, expect_error);
  endtask

  task automatic apb_check(input bit [11:0] addr, input bit [31:0] expected, input string what);
    run(1'b0, addr, '0);
    bn_tb::check_error(1'b0, addr, job_rdata, job_error, 1'b0);
    bn_tb::compare(addr, job_rdata, expected, what);
  endtask

endmodule
