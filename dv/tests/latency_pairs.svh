// sends a set of pairs with disjoint router ports at once, returns the latency of each
task automatic latency_round(input int cls, input bit line, input int round[$],
                             ref int latency[int]);
  bit [39:0] addr_of[int];
  message_t rx;
  longint accepted;
  int s;
  int d;

  start_logs();
  foreach (round[i]) begin
    s = round[i] / MAX_NODES;
    d = round[i] % MAX_NODES;
    addr_of[round[i]] = fresh_addr();
    if (cls == CLS_REQ) send_req(s, d, addr_of[round[i]]);
    else send_rsp(s, d, line, addr_of[round[i]]);
  end
  wait_rx_logged(round.size(), 400, "latency round");
  stop_logs();

  foreach (round[i]) begin
    s = round[i] / MAX_NODES;
    d = round[i] % MAX_NODES;
    accepted = accept_cycle_of(s, addr_of[round[i]]);
    if (accepted < 0 || find_rx(d, s, addr_of[round[i]], rx) != 1) latency[round[i]] = -1;
    else latency[round[i]] = int'(rx.valid_cycle - accepted);
  end
endtask

task automatic test_latency_pairs();
  int remaining[$];
  int later[$];
  int round[$];
  int alone[$];
  int keys[$];
  bit used[int];
  int latency[int];
  int retried;
  int rounds;
  int checked;
  int line_pairs[$];
  int farthest;
  int classes[2] = '{CLS_REQ, CLS_RSP};
  int cls;
  int s;
  int d;
  int expected;
  int seen;
  string name;
  bit clash;
  message_t m;

  checked = 0;
  retried = 0;
  rounds  = 0;
  foreach (classes[c]) begin
    cls  = classes[c];
    name = class_name(cls);
    for (int pair = 0; pair < NODES * NODES; pair++) begin
      remaining.push_back((pair / NODES) * MAX_NODES + pair % NODES);
    end

    while (remaining.size() != 0) begin
      // pack pairs whose routes share no router port
      used.delete();
      round.delete();
      later.delete();
      foreach (remaining[i]) begin
        route_ports(remaining[i] / MAX_NODES, remaining[i] % MAX_NODES, keys);
        clash = 1'b0;
        foreach (keys[k]) clash |= used.exists(keys[k]);
        if (clash) begin
          later.push_back(remaining[i]);
        end else begin
          foreach (keys[k]) used[keys[k]] = 1'b1;
          round.push_back(remaining[i]);
        end
      end
      remaining = later;

      latency.delete();
      latency_round(cls, 1'b0, round, latency);
      rounds++;
      wait_cycles(2);

      foreach (round[i]) begin
        s = round[i] / MAX_NODES;
        d = round[i] % MAX_NODES;
        expected = zero_load_latency(mesh_cfg, cls, s, d, 1'b0);
        if (latency[round[i]] != expected) begin
          // a mismatch counts only if it repeats with nothing else in flight
          retried++;
          alone = '{round[i]};
          latency.delete();
          latency_round(cls, 1'b0, alone, latency);
          wait_cycles(2);
          seen = latency[round[i]];
          if (seen != expected) begin
            fail($sformatf("%s %0d->%0d latency %0d, expected %0d", name, s, d, seen, expected));
          end
        end
        checked++;
      end
    end
  end

  // line RSP on the farthest pairs, a few self pairs and random pairs
  farthest = 0;
  for (int a = 0; a < NODES; a++) begin
    for (int b = 0; b < NODES; b++) begin
      if (hops(mesh_cfg, a, b) > farthest) farthest = hops(mesh_cfg, a, b);
    end
  end
  for (int a = 0; a < NODES; a++) begin
    for (int b = 0; b < NODES; b++) begin
      if (hops(mesh_cfg, a, b) == farthest) line_pairs.push_back(a * MAX_NODES + b);
    end
  end
  for (int i = 0; i < 2; i++) begin
    s = random_node();
    line_pairs.push_back(s * MAX_NODES + s);
  end
  for (int i = 0; i < 14; i++) line_pairs.push_back(random_node() * MAX_NODES + random_node());

  foreach (line_pairs[i]) begin
    m = make_message(CLS_RSP, line_pairs[i] / MAX_NODES, line_pairs[i] % MAX_NODES, '0, 1'b1);
    probe(m, "line RSP latency");
  end

  $display("latency_pairs: %0d REQ and RSP pairs in %0d rounds, %0d rechecked alone", checked,
           rounds, retried);
  $display("latency_pairs: %0d line RSP pairs checked, farthest H %0d", line_pairs.size(),
           farthest);
endtask
