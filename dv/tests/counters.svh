task automatic test_counters();
  cfg_t steps[$];
  cfg_t remapped;
  bn_link_model links = new();
  message_t m;
  int cycles;

  if (!$value$plusargs("TRAFFIC_CYCLES=%d", cycles)) cycles = 500;
  epoch_reset();

  // branches that part and meet again under a remapped map
  if (MESH_X == 4 && MESH_Y == 4 && MESH_Z == 4) begin
    remapped = make_cfg(MODE_TREE, PART_ONE);
    remapped.elev[7] = 4;
    remapped.elev[6] = 5;
    quiet_change(remapped, "ELEV[7]=4, ELEV[6]=5");
    clear_counters();
    start_logs();
    m = make_message(CLS_SNP, 0, -1, mask_of('{22, 23}), 1'b0);
    send_quiet(m, "snoop 0 to {22, 23} under the remapped map");
    check_exact(m, "snoop 0 to {22, 23} under the remapped map");
    stop_logs();
    model_links(links);
    if (links.total() != 11 || links.cnt[21][PORT_EAST] != 2) begin
      fail($sformatf(
           "model: %0d traversals and %0d at 21 East", links.total(), links.cnt[21][PORT_EAST]));
    end
    check_counters(links, "snoop 0 to {22, 23} under the remapped map");

    // phase-2 tree of a distant contact, parting at 2 and meeting again at 22
    remapped = make_cfg(MODE_CP, PART_HALF);
    remapped.elev[10] = 6;
    remapped.elev[14] = 2;
    quiet_change(remapped, "ELEV[10]=6, ELEV[14]=2");
    clear_counters();
    start_logs();
    m = make_message(CLS_SNP, 0, -1, mask_of('{3, 15, 26, 30}), 1'b0);
    send_quiet(m, "snoop 0 to {3, 15, 26, 30} under the remapped map");
    check_exact(m, "snoop 0 to {3, 15, 26, 30} under the remapped map");
    stop_logs();
    model_links(links);
    if (links.total() != 19 || links.cnt[22][PORT_NORTH] != 2) begin
      fail($sformatf(
           "model: %0d traversals and %0d at 22 North", links.total(), links.cnt[22][PORT_NORTH]));
    end
    check_counters(links, "snoop 0 to {3, 15, 26, 30} under the remapped map");
  end

  // random traffic in each mode, each counted from a clear
  steps.push_back(make_cfg(MODE_TREE, PART_QUAD));
  steps.push_back(make_cfg(MODE_SERIAL, PART_QUAD));
  steps.push_back(make_cfg(MODE_CP, PART_QUAD));
  steps.push_back(make_cfg(MODE_CP, PART_HALF));
  steps.push_back(make_cfg(MODE_CP, PART_ONE));
  remapped = make_cfg(MODE_TREE, PART_HALF);
  remapped.elev[COLUMNS/2] = 0;
  remapped.elev[COLUMNS-1] = COLUMNS - 1 - MESH_X;
  steps.push_back(remapped);
  remapped.mode = MODE_CP;
  steps.push_back(remapped);

  foreach (steps[i]) begin
    quiet_change(steps[i], cfg_name(steps[i]));
    clear_counters();
    wait_cycles(10);
    if (i == 0) check_counters_zero($sformatf("after CNT_CTRL under %s", cfg_name(steps[i])));
    start_logs();
    set_rx_random(30, 100);
    random_traffic(cycles, 30);
    set_rx_all(RX_READY);
    drain(30000, cfg_name(steps[i]));
    stop_logs();
    model_links(links);
    check_counters(links, $sformatf("counters under %s", cfg_name(steps[i])));
  end
endtask
