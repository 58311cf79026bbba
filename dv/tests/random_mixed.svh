// random sends, receive backpressure and held ports while the generator runs
task automatic random_traffic(int cycles, int gap_max);
  int countdown [MAX_NODES];
  int held_until[MAX_NODES] [NUM_CLASSES];
  int node;
  int cls;

  foreach (countdown[n]) countdown[n] = $urandom_range(gap_max);
  foreach (held_until[n, c]) held_until[n][c] = 0;

  for (int t = 0; t < cycles; t++) begin
    for (int n = 0; n < NODES; n++) begin
      if (countdown[n] == 0) begin
        if ($urandom_range(99) < 70) send_random(n, 8);
        else send_random(n, random_snoop_size());
        countdown[n] = $urandom_range(gap_max);
      end else begin
        countdown[n]--;
      end
    end

    // now and then a receive port is held low for a while
    if ($urandom_range(199) == 0) begin
      node = random_node();
      cls = $urandom_range(NUM_CLASSES - 1);
      held_until[node][cls] = t + $urandom_range(50, 400);
      agents[node].set_rx(cls, RX_HOLD);
    end
    for (int n = 0; n < NODES; n++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (held_until[n][c] == t && t != 0)
          agents[n].set_rx(c, RX_RANDOM, $urandom_range(20, 100));
      end
    end

    @(posedge clk);
  end
endtask

task automatic test_random_mixed();
  int cycles;

  if (!$value$plusargs("TRAFFIC_CYCLES=%d", cycles)) cycles = 2000;
  set_rx_random(20, 100);
  random_traffic(cycles, 40);

  set_rx_all(RX_READY);
  drain(30000, "random_mixed");
  $display("random_mixed: %0d sends, %0d copies delivered, max latency %0d", scoreboard.sends,
           scoreboard.delivered, scoreboard.max_latency);
endtask
