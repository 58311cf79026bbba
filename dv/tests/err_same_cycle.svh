// empty snoops from several nodes, each delayed by its own number of cycles
task automatic error_round(int nodes[$], int delays[$], string what);
  bit [31:0] data;
  longint accepted[$];
  longint first;
  int expected_node;
  int latest = 0;
  int waited;
  string text = "";

  apb.apb_write(REG_ERR_STATUS, 3);
  apb.apb_check(REG_ERR_STATUS, 0, {"ERR_STATUS cleared before ", what});
  foreach (delays[i]) if (delays[i] > latest) latest = delays[i];
  start_logs();
  @(posedge clk);
  for (int t = 0; t <= latest; t++) begin
    foreach (nodes[i])
    if (delays[i] == t) agents[nodes[i]].send_snp('0, random_tag(), fresh_addr());
    @(posedge clk);
  end
  waited = 0;
  while (queued_all() != 0 && waited < 100) begin
    @(posedge clk);
    waited++;
  end
  stop_logs();

  // the earliest acceptance names NODE, ties to the lowest ID
  first = -1;
  expected_node = -1;
  foreach (nodes[i]) begin
    if (agents[nodes[i]].tx_log.size() != 1) begin
      fail($sformatf("%s: empty snoop from %0d not accepted", what, nodes[i]));
      return;
    end
    accepted.push_back(agents[nodes[i]].tx_log[0].accept_cycle);
    if (first < 0 || accepted[i] < first || (accepted[i] == first && nodes[i] < expected_node)) begin
      first = accepted[i];
      expected_node = nodes[i];
    end
  end

  foreach (nodes[i]) begin
    if (accepted[i] - accepted[0] != delays[i] - delays[0]) begin
      fail($sformatf(
           "%s: snoop from %0d accepted %0d cycles after the first, offered %0d after",
           what,
           nodes[i],
           accepted[i] - accepted[0],
           delays[i] - delays[0]
           ));
      break;
    end
  end

  // logged within 8 cycles of acceptance
  while (cycle < first + 9) @(negedge clk);
  apb.apb_read(REG_ERR_STATUS, data);
  if (data !== {18'd0, 6'(expected_node), 8'h01}) begin
    fail($sformatf("%s: ERR_STATUS 0x%08h, expected NODE %0d", what, data, expected_node));
  end
  foreach (nodes[i]) text = {text, $sformatf(", node %0d at cycle %0d", nodes[i], accepted[i])};
  $display("err_same_cycle: %s,%s, ERR_STATUS 0x%08h", what, text, data);
  apb.apb_write(REG_ERR_STATUS, 1);
  apb.apb_check(REG_ERR_STATUS, 0, {"ERR_STATUS after clearing, ", what});
endtask

task automatic test_err_same_cycle();
  int low;
  int high;

  epoch_reset();

  // fixed corners and neighbours
  error_round('{NODES - 1, 0}, '{0, 0}, "nodes 0 and last together");
  error_round('{1, 0}, '{0, 0}, "nodes 0 and 1 together");
  error_round('{NODES - 1, NODES - 2}, '{0, 0}, "the two last nodes together");
  error_round('{NODES - 1, 5, NODES / 2, 2}, '{0, 0, 0, 0}, "four nodes together");

  // the higher node a cycle or two ahead
  error_round('{NODES - 1, 0}, '{0, 1}, "last node one cycle ahead of 0");
  error_round('{NODES / 2, 1}, '{0, 2}, "middle node two cycles ahead of 1");

  // random pairs
  for (int i = 0; i < 8; i++) begin
    low  = $urandom_range(NODES - 2);
    high = $urandom_range(low + 1, NODES - 1);
    error_round('{high, low}, '{0, 0}, $sformatf("random pair %0d and %0d", low, high));
  end
endtask
