task automatic test_stalled_bcast();
  int victim;
  int source;
  message_t m;
  message_t sent;
  message_t rx;
  longint release_cycle;

  victim = random_node();
  do source = random_node(); while (source == victim);
  $display("stalled_bcast: source %0d, port of node %0d held", source, victim);
  agents[victim].set_rx(CLS_SNP, RX_HOLD);
  wait_cycles(2);

  m = make_message(CLS_SNP, source, -1, mesh_mask(), 1'b0);
  start_logs();
  agents[source].tx_queue[CLS_SNP].push_back(m);
  wait_cycles(1000);

  // every other node on time, the held one not yet
  if (agents[source].tx_log.size() != 1) begin
    fail("broadcast not accepted");
    return;
  end
  sent = agents[source].tx_log[0];
  for (int d = 0; d < NODES; d++) begin
    if (d != victim) check_copy(sent, d, "stalled broadcast");
  end
  if (find_rx(victim, source, m.addr, rx) != 0) fail("held port took a copy");

  release_cycle = cycle;
  agents[victim].set_rx(CLS_SNP, RX_READY);
  wait_rx_logged(NODES, 200, "stalled broadcast after release");
  wait_cycles(SETTLE_CYCLES);
  if (find_rx(victim, source, m.addr, rx) != 1) begin
    fail($sformatf("held node %0d took %0d copies", victim, find_rx(victim, source, m.addr, rx)));
  end else if (rx.accept_cycle < release_cycle) begin
    fail("held node took its copy before the release");
  end
  stop_logs();

  // the network is back to zero-load timing
  probe(make_message(CLS_SNP, source, -1, mesh_mask(), 1'b0), "broadcast after the stall");
endtask
