task automatic test_cp_random();
  int parts[$];
  int part;
  int cycles;
  cfg_t next;
  bn_link_model links = new();

  if (!$value$plusargs("TRAFFIC_CYCLES=%d", cycles)) cycles = 1500;
  if ($value$plusargs("PART=%d", part)) parts.push_back(part);
  else parts = '{PART_QUAD, PART_HALF, PART_ONE};
  epoch_reset();

  foreach (parts[i]) begin
    next = make_cfg(MODE_CP, parts[i]);
    quiet_change(next, cfg_name(next));
    clear_counters();
    wait_cycles(10);
    start_logs();
    set_rx_random(20, 100);
    random_traffic(cycles, 30);
    set_rx_all(RX_READY);
    drain(30000, cfg_name(next));
    stop_logs();
    model_links(links);
    check_counters(links, {"cp_random under ", cfg_name(next)});
    $display("cp_random: %s, %0d sends, %0d copies delivered, max latency %0d", cfg_name(next),
             scoreboard.sends, scoreboard.delivered, scoreboard.max_latency);
  end
endtask
