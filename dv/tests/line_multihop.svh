task automatic test_line_multihop();
  int farthest;
  int pairs[$];
  int s;
  int d;

  farthest = 0;
  for (int a = 0; a < NODES; a++) begin
    for (int b = 0; b < NODES; b++) begin
      if (hops(mesh_cfg, a, b) > farthest) farthest = hops(mesh_cfg, a, b);
    end
  end
  for (int a = 0; a < NODES; a++) begin
    for (int b = 0; b < NODES; b++) begin
      if (hops(mesh_cfg, a, b) == farthest) pairs.push_back(a * MAX_NODES + b);
    end
  end
  $display("line_multihop: %0d pairs at %0d hops", pairs.size(), farthest);

  // each route alone
  foreach (pairs[i]) begin
    probe(make_message(CLS_RSP, pairs[i] / MAX_NODES, pairs[i] % MAX_NODES, '0, 1'b1),
          "line RSP on a longest route");
  end

  // every route at once, four lines each
  for (int k = 0; k < 4; k++) begin
    foreach (pairs[i]) send_rsp(pairs[i] / MAX_NODES, pairs[i] % MAX_NODES, 1'b1, fresh_addr());
  end
  drain(4000, "line_multihop together");

  // again with the receivers stalling the bodies
  for (int n = 0; n < NODES; n++) agents[n].set_rx(CLS_RSP, RX_RANDOM, $urandom_range(10, 60));
  for (int k = 0; k < 4; k++) begin
    foreach (pairs[i]) begin
      s = pairs[i] / MAX_NODES;
      d = pairs[i] % MAX_NODES;
      send_rsp(s, d, 1'b1, fresh_addr());
      send_rsp(s, d, 1'b0, fresh_addr());
    end
  end
  drain(8000, "line_multihop with backpressure");
  set_rx_all(RX_READY);

  $display("line_multihop: %0d copies delivered", scoreboard.delivered);
endtask
