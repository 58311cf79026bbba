// clock, 2.777 ns
always begin
  #(CLOCK_LOW) clk = 1'b1;
  #(CLOCK_HIGH) clk = 1'b0;
end

always @(posedge clk or negedge rst_n) begin
  if (!rst_n) begin
    release_edges <= 0;
  end else if (release_edges < 2) begin
    release_edges <= release_edges + 1;
  end
end

assign running = rst_n && release_edges >= 2;

always @(posedge clk) begin
  if (rst_n && release_edges == 1)->started;
end

// Tasks carry no_inline_task for Verilator, which would otherwise inline every test into one
// coroutine too large for the C++ compiler to build in usable time and memory.

// timing helpers
task automatic wait_cycles(int count);  /*verilator no_inline_task*/
  repeat (count) @(posedge clk);
endtask

// returns just after E2, so the caller acts in the first cycle of operation
task automatic wait_start();  /*verilator no_inline_task*/
  @(started);
endtask

// power-on reset, asserted after time zero as a falling edge, also in a two-state start
task automatic power_on_reset();  /*verilator no_inline_task*/
  #(0.1ns);
  rst_n = 1'b0;
  repeat (RESET_CYCLES) @(posedge clk);
  #(CLOCK_HIGH / 2);
  rst_n = 1'b1;
endtask
