task automatic test_reset_mid();
  int source;
  int target;
  int culprit;
  int keys[$];
  bit on_route[int];
  int node;
  int port;
  bit [31:0] data;
  message_t m;
  message_t sent;
  int delivered_before;

  // traffic with backpressure and one logged error
  set_rx_random(20, 100);
  fork
    random_traffic($urandom_range(300, 900), 20);
    begin
      wait_cycles(100);
      culprit = random_node();
      send_snp(culprit, '0, fresh_addr());
      wait_cycles(50);
      apb.apb_check(REG_ERR_STATUS, {18'd0, 6'(culprit), 8'h01}, "ERR_STATUS before reset");
    end
  join
  apb.apb_read(link_cnt_addr(culprit, PORT_LOCAL), data);
  if (data == 0) fail("Local counter of a busy node reads zero before reset");

  // reset while messages are in flight and waiting in receive ports
  $display("reset_mid: reset at cycle %0d with %0d copies outstanding", cycle,
           scoreboard.outstanding());
  delivered_before = scoreboard.delivered;
  reset_block($urandom_range(2, 8), random_offset(), random_offset());
  set_rx_all(RX_READY);
  wait_start();

  // first cycle after E2
  source = random_node();
  target = random_node();
  m = make_message(CLS_REQ, source, target, '0, 1'b0);
  start_logs();
  fork
    agents[source].tx_queue[CLS_REQ].push_back(m);
    apb.apb_check(REG_ERR_STATUS, 0, "ERR_STATUS after reset");
  join
  wait_rx_logged(1, 200, "first send after reset");
  stop_logs();
  if (agents[source].tx_log.size() == 1) begin
    sent = agents[source].tx_log[0];
    if (sent.accept_cycle != start_cycle + 1) fail("first send after reset not accepted at once");
    check_copy(sent, target, "first send after reset");
  end

  // registers back at their reset values
  apb.apb_check(REG_EPOCH_STATUS, 32'h10, "EPOCH_STATUS after reset");
  apb.apb_check(REG_MC_MODE_ACTIVE, MODE_TREE, "MC_MODE_ACTIVE after reset");
  apb.apb_check(REG_PART_ACTIVE, PART_QUAD, "PART_ACTIVE after reset");
  route_ports(source, target, keys);
  foreach (keys[k]) if (keys[k] % 2 == 1) on_route[keys[k]/2] = 1'b1;
  for (int i = 0; i < 24; i++) begin
    node = random_node();
    port = $urandom_range(NUM_PORTS - 1);
    if (!port_exists(mesh_cfg, node, port) || on_route.exists(8 * node + port)) continue;
    apb.apb_check(link_cnt_addr(node, port), 0, $sformatf("LINK_CNT[%0d][%0d]", node, port));
  end

  // new traffic is delivered in full
  set_rx_random(20, 100);
  random_traffic(400, 20);
  set_rx_all(RX_READY);
  drain(30000, "reset_mid");
  $display("reset_mid: %0d copies delivered after reset", scoreboard.delivered - delivered_before);
endtask
