task automatic test_go_stalled();
  int holder;
  int source;
  int other;
  message_t waiting;
  message_t late[$];
  longint release_cycle;
  longint accepted;

  epoch_reset();
  start_logs();

  // a waiting snoop holds the change in DRAIN
  holder = random_node();
  do source = random_node(); while (source == holder);
  $display("go_stalled: SNP port of node %0d held, message from %0d", holder, source);
  hold_with_waiting(holder, CLS_SNP, source, "held SNP port", waiting);

  write_shadow(make_cfg(MODE_CP, PART_HALF));
  start_go();

  // sends offered while held stay waiting
  for (int i = 0; i < 8; i++) begin
    do other = random_node(); while (other == holder);
    late.push_back(make_message(CLS_REQ, other, random_node(), '0, 1'b0));
    agents[other].tx_queue[CLS_REQ].push_back(late[i]);
  end
  poll_held(600, "first change");
  if (copies_at(holder, source, waiting.addr) != 0) fail("held port took its snoop");

  // DONE follows the release
  release_cycle = cycle;
  agents[holder].set_rx(CLS_SNP, RX_READY);
  wait_done(GO_BUDGET, "first change after the release");
  check_active("after the release");
  $display("go_stalled: DONE read %0d cycles after the release", cycle - release_cycle);
  drain(4000, "sends held by the change");
  foreach (late[i]) begin
    accepted = accept_cycle_of(late[i].src, late[i].addr);
    if (accepted <= release_cycle) begin
      fail($sformatf(
           "REQ from %0d accepted at cycle %0d, before the release at %0d",
           late[i].src,
           accepted,
           release_cycle
           ));
    end
    check_exact(late[i], "REQ offered during the change");
  end
  check_exact(waiting, "held snoop");

  // back-to-back GOs: an RSP offered during one change is taken at its DONE and holds the next
  agents[holder].set_rx(CLS_RSP, RX_HOLD);
  write_shadow(make_cfg(MODE_SERIAL, PART_QUAD));
  start_go();
  waiting = make_message(CLS_RSP, source, holder, '0, 1'b1);
  agents[source].tx_queue[CLS_RSP].push_back(waiting);
  wait_done(GO_BUDGET, "change before back-to-back GOs");
  start_go();
  apb.apb_write(REG_EPOCH_CMD, 1, 1'b1);
  accepted = accept_cycle_of(source, waiting.addr);
  if (accepted < 0 || accepted >= go_cycle + 5) begin
    fail($sformatf(
         "RSP offered during the change not taken before the next GO (cycle %0d, GO %0d)",
         accepted,
         go_cycle
         ));
  end
  poll_held(200, "change after back-to-back GOs");
  agents[holder].set_rx(CLS_RSP, RX_READY);
  wait_done(GO_BUDGET, "change after back-to-back GOs");
  check_active("after back-to-back GOs");
  apb.apb_check(REG_EPOCH_STATUS, idle_status(), "EPOCH_STATUS counts each accepted GO once");
  check_exact(waiting, "RSP held across the second change");
  drain(4000, "go_stalled");
  stop_logs();
endtask
