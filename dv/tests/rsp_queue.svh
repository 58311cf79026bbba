task automatic test_rsp_queue();
  int target;
  int first;
  int second;
  bit [39:0] line_addr[3];
  bit [39:0] req_addr;
  message_t rx;
  int order[$];
  bn_agent sink;

  target = random_node();
  do first = random_node(); while (first == target);
  do second = random_node(); while (second == target || second == first);
  $display("rsp_queue: RSP port of node %0d held, sources %0d and %0d", target, first, second);
  agents[target].set_rx(CLS_RSP, RX_HOLD);
  wait_cycles(2);

  // two line RSPs from one source and one from another
  start_logs();
  foreach (line_addr[i]) line_addr[i] = fresh_addr();
  send_rsp(first, target, 1'b1, line_addr[0]);
  send_rsp(first, target, 1'b1, line_addr[1]);
  send_rsp(second, target, 1'b1, line_addr[2]);
  wait_cycles(20);

  // another class to the same node still gets through
  req_addr = fresh_addr();
  send_req(first, target, req_addr);
  wait_cycles(400);
  if (find_rx(target, first, req_addr, rx) != 1) fail("REQ held back by the stalled RSP port");
  if (agents[target].rx_messages[CLS_RSP] != 0) fail("held RSP port took a message");

  agents[target].set_rx(CLS_RSP, RX_READY);
  drain(1000, "rsp_queue");
  stop_logs();

  sink = agents[target];
  foreach (sink.rx_log[i]) begin
    if (sink.rx_log[i].cls == CLS_RSP && sink.rx_log[i].src == first) begin
      order.push_back(sink.rx_log[i].addr == line_addr[0] ? 0 : 1);
    end
  end
  if (order.size() != 2 || order[0] != 0 || order[1] != 1) begin
    fail($sformatf("line RSPs from %0d arrived as %p", first, order));
  end

  // credits are back
  probe(make_message(CLS_RSP, first, target, '0, 1'b1), "line RSP after the stall");
endtask
