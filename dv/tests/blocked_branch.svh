task automatic test_blocked_branch();
  int victim;
  int source;
  bit [39:0] first_addr;
  bit [63:0] first_mask;
  bit [63:0] mask;
  message_t rx;
  int burst;

  victim = random_node();
  do source = random_node(); while (hops(mesh_cfg, source, victim) < 2);
  $display("blocked_branch: source %0d, port of node %0d held", source, victim);
  agents[victim].set_rx(CLS_SNP, RX_HOLD);
  wait_cycles(2);

  // back-to-back snoops, most of them through the held port
  start_logs();
  burst = 16;
  for (int i = 0; i < burst; i++) begin
    mask = random_mask($urandom_range(2, 16));
    mask[victim] = (i % 4 != 3);
    mask[source] = 1'b0;
    if (mask == '0) mask[(source+1)%NODES] = 1'b1;
    if (i == 0) begin
      first_addr = fresh_addr();
      first_mask = mask;
      send_snp(source, mask, first_addr);
    end else begin
      send_snp(source, mask, fresh_addr());
    end
  end
  wait_cycles(600);

  // the other branches of the first snoop are not held back
  for (int d = 0; d < NODES; d++) begin
    if (first_mask[d] && d != victim && find_rx(d, source, first_addr, rx) != 1) begin
      fail($sformatf("first snoop not delivered to %0d while %0d was held", d, victim));
    end
  end
  if (agents[victim].rx_log.size() != 0) fail("held port took a copy");
  stop_logs();

  agents[victim].set_rx(CLS_SNP, RX_READY);
  drain(2000, "blocked_branch");
  $display("blocked_branch: %0d copies delivered", scoreboard.delivered);
endtask
