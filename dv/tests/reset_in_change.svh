// GO in the first cycle after reset, then reset values, then counted traffic
task automatic after_change_reset(string what);
  bn_link_model links = new();

  set_rx_all(RX_READY);
  epoch_reset();
  wait_start();
  start_go();
  wait_done(GO_BUDGET, {"GO in the first cycle after ", what});
  if (epoch_count != 1) return;
  check_active({"after ", what});
  check_shadow({"after ", what});
  apb.apb_check(REG_ERR_STATUS, 0, {"ERR_STATUS after ", what});
  apb.apb_check(REG_MESH_INFO, mesh_info(mesh_cfg), {"MESH_INFO after ", what});
  check_counters_zero({"counters after ", what});

  start_logs();
  set_rx_random(30, 100);
  random_traffic(200, 30);
  set_rx_all(RX_READY);
  drain(30000, {"traffic after ", what});
  stop_logs();
  model_links(links);
  check_counters(links, {"counters of the traffic after ", what});
endtask

task automatic test_reset_in_change();
  cfg_t next;
  int delay;
  int holder;
  message_t waiting;

  epoch_reset();
  next = make_cfg(MODE_CP, PART_HALF);
  next.elev[COLUMNS/2] = 0;

  // reset a few cycles after a GO with traffic in flight
  for (int round = 0; round < 2; round++) begin
    write_shadow(next);
    set_rx_random(20, 100);
    random_traffic(200, 12);
    apb.apb_write(REG_EPOCH_CMD, 1);
    delay = $urandom_range(0, 12);
    wait_cycles(delay);
    $display("reset_in_change: reset %0d cycles after GO with %0d copies outstanding", delay,
             scoreboard.outstanding());
    reset_block($urandom_range(1, 6), random_offset(), random_offset());
    after_change_reset($sformatf("a reset %0d cycles after GO", delay));
  end

  // reset while a held port keeps the change in DRAIN
  holder = random_node();
  write_shadow(next);
  hold_with_waiting(holder, CLS_RSP, random_node(), "held RSP port", waiting);
  start_go();
  poll_held(100, "change held before the reset", 1'b0);
  reset_block($urandom_range(1, 6), random_offset(), random_offset());
  after_change_reset("a reset in DRAIN");
endtask
