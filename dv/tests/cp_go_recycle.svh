task automatic test_cp_go_recycle();
  int contact = 22 % NODES;
  int contact_part;
  int source;
  cfg_t steps[$];
  message_t held[$];
  message_t m;
  bn_link_model links = new();
  longint resume;

  epoch_reset();

  // tree to column partition and back under load
  steps.push_back(make_cfg(MODE_CP, PART_QUAD));
  steps.push_back(make_cfg(MODE_CP, PART_HALF));
  steps.push_back(make_cfg(MODE_TREE, PART_HALF));
  steps.push_back(make_cfg(MODE_CP, PART_QUAD));
  fork
    rate_traffic(0.10, 10, 12);
    begin
      wait_cycles(400);
      foreach (steps[i]) begin
        write_shadow(steps[i]);
        start_go();
        wait_done(GO_BUDGET, {"change under load to ", cfg_name(steps[i])});
        while (resume_cycle < 0 && cycle - go_cycle < GO_BUDGET) @(negedge clk);
        resume = (resume_cycle < 0) ? cycle - go_cycle : resume_cycle - go_cycle;
        $display("cp_go_recycle: %s, sends resumed %0d cycles after GO", cfg_name(steps[i]),
                 resume);
        if (resume > 600) fail($sformatf("sends resumed %0d cycles after GO, limit 600", resume));
        wait_cycles(400);
      end
      load_stop = 1'b1;
    end
  join
  drain(30000, "cp_go_recycle under load");

  // phase-1 copies wait at a contact whose snoop port is held, then GO
  write_shadow(make_cfg(MODE_TREE, PART_QUAD));
  clear_counters();
  wait_cycles(10);
  contact_part = partition_of(mesh_cfg, node_col(mesh_cfg, contact));
  agents[contact].set_rx(CLS_SNP, RX_HOLD);
  start_logs();
  for (int i = 0; i < 24; i++) begin
    source = node_outside(contact_part);
    m = make_message(CLS_SNP, source, -1, mask_through(source, contact), 1'b0);
    held.push_back(m);
    agents[source].tx_queue[CLS_SNP].push_back(m);
    wait_cycles(4);
  end
  wait_for_valid(contact, CLS_SNP, 400, "snoop at the held contact");
  wait_cycles(200);
  $display("cp_go_recycle: GO with %0d copies outstanding", scoreboard.outstanding());
  start_go();
  poll_held(300, "GO with phase-1 copies waiting", 1'b0);
  agents[contact].set_rx(CLS_SNP, RX_READY);
  wait_done(GO_BUDGET, "change after the contact's release");
  check_active("after the contact's release");

  // tree traffic after the change, then deliveries and counters of both epochs
  for (int i = 0; i < 32; i++) send_random(random_node(), 16);
  drain(20000, "cp_go_recycle after the release");
  stop_logs();
  foreach (held[i]) check_exact(held[i], "snoop held at the contact across the GO");
  model_links(links);
  check_counters(links, "counters across the GO");
endtask
