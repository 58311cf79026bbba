task automatic test_drain_ejection();
  int holder = 22 % NODES;
  int source = 45 % NODES;
  message_t first;
  message_t second;
  message_t last;
  bit sent_last = 1'b0;
  bit [31:0] status;
  longint start;
  int order[$];

  epoch_reset();
  quiet_change(make_cfg(MODE_CP, PART_QUAD), "COLUMN_PARTITION");
  write_shadow(make_cfg(MODE_TREE, PART_QUAD));
  start_logs();

  // snoops A and B wait at the held node
  agents[holder].set_rx(CLS_SNP, RX_HOLD);
  first  = make_message(CLS_SNP, source, -1, mask_of('{holder, 9 % NODES, 63 % NODES}), 1'b0);
  second = make_message(CLS_SNP, source, -1, mask_of('{holder, 23 % NODES, 5 % NODES}), 1'b0);
  agents[source].tx_queue[CLS_SNP].push_back(first);
  agents[source].tx_queue[CLS_SNP].push_back(second);
  wait_for_valid(holder, CLS_SNP, 400, "snoop A at the held node");
  wait_cycles(100);

  // TREE and GO: DONE stays clear while the node holds them
  start_go();
  start = cycle;
  while (cycle - start < 400) begin
    apb.apb_read(REG_EPOCH_STATUS, status);
    if (status[STATUS_DONE] && !sent_last) begin
      fail($sformatf(
           "DONE set %0d cycles after GO while node %0d holds two snoops", cycle - go_cycle, holder
           ));
      last = make_message(CLS_SNP, source, -1, mask_of('{holder}), 1'b0);
      agents[source].tx_queue[CLS_SNP].push_back(last);
      sent_last = 1'b1;
    end
  end

  // release, then C after DONE
  agents[holder].set_rx(CLS_SNP, RX_READY);
  if (!sent_last) begin
    wait_done(GO_BUDGET, "change after the release");
    last = make_message(CLS_SNP, source, -1, mask_of('{holder}), 1'b0);
    agents[source].tx_queue[CLS_SNP].push_back(last);
  end
  drain(4000, "drain_ejection");
  stop_logs();

  check_exact(first, "snoop A");
  check_exact(second, "snoop B");
  check_exact(last, "snoop C");
  foreach (agents[holder].rx_log[i]) begin
    if (agents[holder].rx_log[i].addr == first.addr) order.push_back(0);
    if (agents[holder].rx_log[i].addr == second.addr) order.push_back(1);
    if (agents[holder].rx_log[i].addr == last.addr) order.push_back(2);
  end
  if (order.size() != 3 || order[2] != 2) begin
    fail($sformatf("node %0d took the snoops in the order %p, C must come last", holder, order));
  end
endtask
