// Errors may be logged up to LOG_DELAY cycles after their cause, and the model logs them at the
// cause, so the log is read back only where that freedom cannot change what it holds.
function automatic bit log_settles_alike(longint first_edge, longint second_edge);
  longint gap = second_edge - first_edge;
  return gap < -2 || gap > LOG_DELAY + 2;
endfunction

task automatic read_error_status(bit [31:0] expected, string what);  /*verilator no_inline_task*/
  bit [31:0] value;
  wait_cycles(LOG_DELAY + 4);
  reg_read(REG_ERR_STATUS, value);
  check_value({what, ": ERR_STATUS"}, value, expected);
endtask

task automatic clear_error_log(string what);  /*verilator no_inline_task*/
  bit [31:0] value;
  wait_cycles(LOG_DELAY + 4);
  clear_errors();
  reg_read(REG_ERR_STATUS, value);
  check_value({what, ": ERR_STATUS after the clear"}, value, 0);
  reg_read(REG_ERR_INFO, value);
  check_value({what, ": ERR_INFO after the clear"}, value, 0);
endtask

// a REQ error and an RSP error from two caches, released around each other
task automatic two_errors_case(int offset);  /*verilator no_inline_task*/
  bit [39:0] addr = fresh_line(offset + 40);
  int requester = 3;
  int responder = 8;
  string what = $sformatf("REQ_OPCODE and RSP_OPCODE, offset %0d", offset);
  longint since = port_edge;
  longint req_edge;
  bit line;
  bit [31:0] value;

  hold_requests(requester);
  net_ctl.hold(CLS_RSP, responder, HOME);
  caches[requester].raw_request(5, addr, HOME);
  caches[responder].raw_response(3, 0, addr);
  wait_cycles(4);
  release_apart(CLS_REQ, requester, CLS_RSP, responder, offset);
  wait_quiet(2000, what);
  expect_response(requester, ERR, what);

  read_error_status((1 << E_REQ_OPCODE) | (1 << E_RSP_OPCODE), what);
  req_edge = first_port(PORT_REQ, addr, since);
  if (log_settles_alike(req_edge, rsp_in_edge(responder, 3, addr, since, line))) begin
    reg_read(REG_ERR_INFO, value);
  end
  clear_error_log(what);
endtask

// a write-1-to-clear of ERR_STATUS around a new error of the bit it clears
task automatic clear_meets_error_case(int offset);  /*verilator no_inline_task*/
  bit [39:0] addr = fresh_line(offset + 80);
  int requester = 20;
  string what = $sformatf("ERR_STATUS clear and REQ_OPCODE, offset %0d", offset);
  longint since;
  longint req_edge;
  longint clear_edge;
  bit [31:0] value;

  complete_raw_request(11, 6, addr, {what, ": earlier error"});
  read_error_status(1 << E_REQ_OPCODE, {what, ": earlier error"});

  since = port_edge;
  hold_requests(requester);
  caches[requester].raw_request(7, addr, HOME);
  wait_cycles(4);
  between_edges();
  fork
    begin
      if (offset > 0) wait_cycles(offset);
      reg_write(REG_ERR_STATUS, 1 << E_REQ_OPCODE);
      clear_edge = port_edge;
    end
    begin
      if (offset < 0) wait_cycles(-offset);
      release_requests(requester);
    end
  join
  wait_quiet(2000, what);
  expect_response(requester, ERR, what);

  req_edge = first_port(PORT_REQ, addr, since);
  if (log_settles_alike(req_edge, clear_edge)) begin
    read_error_status(clear_edge < req_edge ? 1 << E_REQ_OPCODE : 0, what);
    reg_read(REG_ERR_INFO, value);
    reg_read(REG_ERR_ADDR_LO, value);
  end
  clear_error_log(what);
endtask

task automatic test_err_meet();  /*verilator no_inline_task*/
  int low;
  int high;
  offset_window(low, high, -10, 14);
  start_directed(40000 + 1500 * (high - low + 1));
  for (int offset = low; offset <= high; offset++) begin
    if (run_case("two_errors")) two_errors_case(offset);
    if (run_case("clear")) clear_meets_error_case(offset);
  end
  finish_directed("err_meet");
endtask
